# ============================================================================
# tools.mk : commands of the simulator, synthesis and checkers
# ============================================================================
SIM          ?= poppy sim
SIM_RANDOM   ?= --two-state=random:%s --two-state-module %s
SIM_BUILD_ERROR ?= ^[^ ]+:[0-9]+: error:
VERILATOR    ?= verilator
SLANG        ?= slang
ELAB_LINT    ?= gatesyn lint --rules chip --no-latches
# A netlist with the cell models, without their timing
SIM_GATE     ?= -nospecify --timescale 1ns/1ps
# Mutant runs stop at the 100th error. A mutant that breaks an asserted
# protocol every cycle otherwise logs until the wall-clock limit, which is no kill.
SIM_MUTANT   ?= $(SIM) $(SIM_SERIAL) --stop-after-errors 100
# One thread a run, for runs that share the machine with other runs
SIM_SERIAL   ?= --threads 1 --build-threads 1
export SIM SIM_RANDOM SIM_BUILD_ERROR SIM_MUTANT SIM_SERIAL

# Compiled model of a testbench, built once and run for many seeds (the
# campaign): the compiler's options, to which the file list, top and build
# folder are added, and the options of each run
SIM_COMPILE  ?= $(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign fast \
                --x-initial unique --build-jobs 2 \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
SIM_RUN_ARGS ?= +verilator+error+limit+100000
export SIM_COMPILE SIM_RUN_ARGS

# Synthesis at the slow corner: script TOP FILE_LIST SDC OUT_DIR THREADS
SYNTH        ?= gatesyn tools/lv_synth.tcl
SYNTH_THREADS ?= 4

# Layout under the stock flow, with the router in place of openroad. Long
# steps end early, with a whole design, at the layout's deadline (seconds
# since 1970), and the router then exits with 5.
# The detailed route ends after PNR_ROUTE_TIME seconds, with the violations
# left, so that the final report still runs within the layout's time.
PNR_ROUTE_TIME ?= 1800
LAYOUT_FLOW  ?= OPENROAD_EXE=$(shell command -v laypnr) PNR_DEADLINE=$(LAYOUT_DEADLINE) \
                DETAILED_ROUTE_ARGS="-droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 \
                -droute_time_limit $(PNR_ROUTE_TIME)"
