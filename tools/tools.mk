# ============================================================================
# tools.mk : commands of the simulator, synthesis and checkers
# ============================================================================
SIM          ?= poppy sim
SIM_RANDOM   ?= --two-state=random:%s --two-state-module %s
SIM_BUILD_ERROR ?= ^[^ ]+:[0-9]+: error:
VERILATOR    ?= verilator
SLANG        ?= slang
ELAB_LINT    ?= gatesyn lint --rules chip --no-latches
export SIM SIM_RANDOM SIM_BUILD_ERROR

# Synthesis at the slow corner: script TOP FILE_LIST SDC OUT_DIR THREADS
SYNTH        ?= gatesyn tools/lv_synth.tcl
SYNTH_THREADS ?= 4

# Layout under the stock flow, with the router in place of openroad
LAYOUT_FLOW  ?= OPENROAD_EXE=$(shell command -v laypnr)
