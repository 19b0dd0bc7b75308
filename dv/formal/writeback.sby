[tasks]
bounds
bounds_reach
progress

[options]
vcd_sim on
bounds: mode prove
bounds: depth 2
bounds_reach: mode cover
bounds_reach: depth 20
progress: mode prove

[engines]
bounds: smtbmc bitwuzla
bounds_reach: smtbmc yices
progress: abc pdr

[script]
bounds: read_slang -I . -D LV_FORMAL_BOUNDS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
bounds_reach: read_slang -I . -D LV_FORMAL_BOUNDS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
progress: read_slang -I . -D LV_FORMAL_PROGRESS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
prep -top lv_writeback_formal
flatten
memory_map
setundef -undriven -anyseq
opt_clean

[files]
lv_writeback_formal.sv
../../rtl/include/lv_defs.vh
../../rtl/re/pixel/lv_writeback.v
../../rtl/re/pixel/lv_wb_source.v
../../rtl/re/pixel/lv_wb_burst.v
../../rtl/re/pixel/lv_wb_progress.v
../../rtl/re/pixel/lv_buf_layout.v
../../rtl/common/lv_fifo.v
../../rtl/common/lv_reg_slice.v
lv_rc_comp_free.v
