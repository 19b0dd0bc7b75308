[tasks]
bounds
reach

[options]
bounds: mode prove
bounds: depth 2
reach: mode cover
reach: depth 10

[engines]
smtbmc yices

[script]
read_slang -I . --top lv_sched_status_formal lv_sched_status_formal.sv lv_sched_status.v lv_fifo.v
prep -top lv_sched_status_formal
flatten
memory_map
setundef -undriven -anyseq
opt_clean

[files]
lv_sched_status_formal.sv
../../rtl/include/lv_defs.vh
../../rtl/top/lv_sched_status.v
../../rtl/common/lv_fifo.v
