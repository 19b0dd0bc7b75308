[tasks]
layout
window
base
issue
reach

[options]
layout: mode prove
layout: depth 3
window: mode prove
window: depth 3
base: mode prove
base: depth 1
issue: mode prove
issue: depth 3
reach: mode cover
reach: depth 20

[engines]
layout: smtbmc yices
window: smtbmc yices
base: smtbmc bitwuzla
issue: smtbmc yices
reach: smtbmc yices

[script]
layout: read_slang -I . -D LV_FORMAL_LAYOUT --top lv_ref_fetch_formal lv_ref_fetch_formal.sv lv_ref_fetch.v lv_ref_lane_free.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v
window: read_slang -I . -D LV_FORMAL_WINDOW --top lv_ref_fetch_formal lv_ref_fetch_formal.sv lv_ref_fetch.v lv_ref_lane_free.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v
base: read_slang -I . -D LV_FORMAL_BASE --top lv_ref_fetch_formal lv_ref_fetch_formal.sv lv_ref_fetch.v lv_ref_lane_free.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v
issue: read_slang -I . -D LV_FORMAL_ISSUE --top lv_ref_fetch_formal lv_ref_fetch_formal.sv lv_ref_fetch.v lv_ref_lane_free.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v
reach: read_slang -I . --top lv_ref_fetch_formal lv_ref_fetch_formal.sv lv_ref_fetch.v lv_ref_lane_free.v lv_buf_layout.v lv_fifo.v lv_reg_slice.v
prep -top lv_ref_fetch_formal
flatten
memory_map
# The fill and window order queues only decide when a window moves on and
# feed the cut lanes and the window rows, so their readies are left free.
cutpoint lv_ref_fetch_formal/w:u_dut.order_in_ready lv_ref_fetch_formal/w:u_dut.fill_in_ready
setundef -undriven -anyseq
opt_clean
setundef -anyseq
opt -fast

[files]
lv_ref_fetch_formal.sv
lv_ref_lane_free.v
../../rtl/include/lv_defs.vh
../../rtl/re/motion/lv_ref_fetch.v
../../rtl/re/pixel/lv_buf_layout.v
../../rtl/common/lv_fifo.v
../../rtl/common/lv_reg_slice.v
