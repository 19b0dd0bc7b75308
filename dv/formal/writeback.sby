[tasks]
bounds
bounds_reach
progress
acct
acct_reach

[options]
vcd_sim on
bounds: mode prove
bounds: depth 2
bounds_reach: mode cover
bounds_reach: depth 32
progress: mode prove
acct: mode prove
acct: depth 2
acct_reach: mode cover
acct_reach: depth 24

[engines]
bounds: smtbmc bitwuzla
bounds_reach: smtbmc yices
progress: abc pdr
acct: smtbmc yices
acct_reach: smtbmc yices

[script]
bounds: read_slang -I . -D LV_FORMAL_BOUNDS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
bounds_reach: read_slang -I . -D LV_FORMAL_BOUNDS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
progress: read_slang -I . -D LV_FORMAL_PROGRESS --top lv_writeback_formal lv_writeback_formal.sv lv_writeback.v lv_wb_source.v lv_wb_burst.v lv_wb_progress.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v lv_rc_comp_free.v
acct: read_slang -I . --top lv_wb_burst_formal lv_wb_burst_formal.sv lv_wb_burst.v lv_fifo.v
acct_reach: read_slang -I . -D LV_FORMAL_ACCT_REACH --top lv_wb_burst_formal lv_wb_burst_formal.sv lv_wb_burst.v lv_fifo.v
bounds: prep -top lv_writeback_formal
bounds_reach: prep -top lv_writeback_formal
progress: prep -top lv_writeback_formal
acct: prep -top lv_wb_burst_formal
acct_reach: prep -top lv_wb_burst_formal
flatten
memory_map
setundef -undriven -anyseq
opt_clean

[files]
lv_writeback_formal.sv
lv_wb_burst_formal.sv
../../rtl/include/lv_defs.vh
../../rtl/re/pixel/lv_writeback.v
../../rtl/re/pixel/lv_wb_source.v
../../rtl/re/pixel/lv_wb_burst.v
../../rtl/re/pixel/lv_wb_progress.v
../../rtl/re/pixel/lv_buf_layout.v
../../rtl/common/lv_fifo.v
../../rtl/common/lv_reg_slice.v
lv_rc_comp_free.v
