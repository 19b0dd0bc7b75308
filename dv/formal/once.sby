[tasks]
off
on
edge
reach
small

[options]
vcd_sim on
off: mode bmc
off: depth 24
on: mode bmc
on: depth 23
edge: mode bmc
edge: depth 24
reach: mode cover
reach: depth 24
small: mode bmc
small: depth 32

[engines]
smtbmc bitwuzla

[script]
off: read_slang -I . -D LV_FORMAL_COPY_OFF --top lv_wb_once_formal lv_wb_once_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_model.v
on: read_slang -I . -D LV_FORMAL_COPY_ON --top lv_wb_once_formal lv_wb_once_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_model.v
edge: read_slang -I . -D LV_FORMAL_EDGE --top lv_wb_once_formal lv_wb_once_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_model.v
small: read_slang -I . -D LV_FORMAL_EDGE -D LV_FORMAL_SMALL --top lv_wb_once_formal lv_wb_once_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_model.v
reach: read_slang -I . --top lv_wb_once_formal lv_wb_once_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_model.v
prep -top lv_wb_once_formal
flatten
memory_map
setundef -undriven -anyseq
opt_clean
splitcells
opt_clean

[files]
lv_wb_once_formal.sv
lv_rc_comp_model.v
../../rtl/include/lv_defs.vh
../../rtl/re/pixel/lv_writeback.v
../../rtl/re/pixel/lv_wb_source.v
../../rtl/re/pixel/lv_wb_burst.v
../../rtl/re/pixel/lv_wb_progress.v
../../rtl/re/pixel/lv_buf_layout.v
../../rtl/common/lv_fifo.v
../../rtl/common/lv_reg_slice.v
