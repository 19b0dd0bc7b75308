# ============================================================================
# lv_mvd_dsf.eqy : mutants of lv_mvd_dsf against the original
# ============================================================================
# sets: STAGES=0 | STAGES=3

[gold]
read_verilog -sv -I @INCLUDE@ @GOLD@
chparam -set STAGES @STAGES@ lv_mvd_dsf
prep -top lv_mvd_dsf
memory_map
opt_clean

[gate]
read_verilog -sv -I @INCLUDE@ @GATE@
chparam -set STAGES @STAGES@ lv_mvd_dsf
prep -top lv_mvd_dsf
memory_map
opt_clean

[strategy sat]
use sat
depth 4
