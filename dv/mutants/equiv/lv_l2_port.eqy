# ============================================================================
# lv_l2_port.eqy : mutants of lv_l2_port inside lv_l2 against the original
# ============================================================================
# sets: NP=2 | NP=1
# The port is compared inside the flattened L2, so the proof sees what the
# L2 drives into it. The RAM wrappers are black boxes on both sides.

[gold]
read_verilog -sv -I @INCLUDE@ @ROOT@/rtl/common/lv_fifo.v @ROOT@/rtl/common/lv_rr_arb.v
read_verilog -sv -I @INCLUDE@ -lib @ROOT@/rtl/common/lv_ram_sp.v
read_verilog -sv -I @INCLUDE@ @ROOT@/rtl/top/lv_l2.v @ROOT@/rtl/top/lv_l2_bank.v @GOLD@
chparam -set NP @NP@ lv_l2
prep -top lv_l2
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -I @INCLUDE@ @ROOT@/rtl/common/lv_fifo.v @ROOT@/rtl/common/lv_rr_arb.v
read_verilog -sv -I @INCLUDE@ -lib @ROOT@/rtl/common/lv_ram_sp.v
read_verilog -sv -I @INCLUDE@ @ROOT@/rtl/top/lv_l2.v @ROOT@/rtl/top/lv_l2_bank.v @GATE@
chparam -set NP @NP@ lv_l2
prep -top lv_l2
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 4
