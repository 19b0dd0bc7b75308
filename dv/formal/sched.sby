[tasks]
order
order_bmc
bound

[options]
vcd_sim on
order: mode prove
order_bmc: mode bmc
order_bmc: depth 60
bound: mode bmc
bound: depth 80

[engines]
order: abc pdr
order_bmc: abc bmc3
bound: abc bmc3

[script]
read_slang -I . --top lv_sched_formal lv_sched_formal.sv lv_sched.v lv_sched_admit_free.v lv_sched_status_free.v lv_ram_tp_free.v lv_fifo.v
prep -top lv_sched_formal
flatten
setundef -undriven -anyseq
opt_clean
techmap
opt -fast
setundef -anyseq

[files]
lv_sched_formal.sv
lv_sched_admit_free.v
lv_sched_status_free.v
lv_ram_tp_free.v
../../rtl/include/lv_defs.vh
../../rtl/top/lv_sched.v
../../rtl/common/lv_fifo.v
