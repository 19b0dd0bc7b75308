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
read_slang -I . --top lv_rec_wr_formal lv_rec_wr_formal.sv lv_rec_wr.v lv_fifo.v lv_ram_tp_free.v
prep -top lv_rec_wr_formal
flatten
memory_map
setundef -undriven -anyseq
opt_clean

[files]
lv_rec_wr_formal.sv
lv_ram_tp_free.v
../../rtl/include/lv_defs.vh
../../rtl/ed/lv_rec_wr.v
../../rtl/common/lv_fifo.v
