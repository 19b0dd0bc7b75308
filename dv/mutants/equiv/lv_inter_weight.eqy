# ============================================================================
# lv_inter_weight.eqy : mutants of lv_inter_weight against the original
# ============================================================================

[gold]
read_verilog -sv -I @INCLUDE@ @GOLD@
prep -top lv_inter_weight
memory_map
opt_clean

[gate]
read_verilog -sv -I @INCLUDE@ @GATE@
prep -top lv_inter_weight
memory_map
opt_clean

# One partition, solved at word level, where the unchanged multipliers are
# equal terms at once. Bit-level SAT takes minutes on each of them.
[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
