# ============================================================================
# tools.mk : commands of the simulator, synthesis and checkers
# ============================================================================
SIM          ?= poppy sim
SIM_RANDOM    = --two-state=random:$(1) --two-state-module $(2)
VERILATOR    ?= verilator
SLANG        ?= slang
ELAB_LINT    ?= gatesyn lint --rules chip --no-latches
export SIM
