# =============================================================================
# tools.mk : commands of the simulator, synthesis and open tools
# =============================================================================

POPPY     ?= poppy

# Simulators by kind, the names that test lists, results and the mutant table
# use: the four-state event simulator and Verilator
SIM_KINDS  = fourstate verilator
GATESYN   ?= gatesyn
VERILATOR ?= verilator
SLANG     ?= slang
RUMUR     ?= rumur
SBY       ?= sby
MODEL_CC  ?= cc

# One test in one simulator, several seeds
SIM_RUN    = tools/run_sim

# Whole-design elaboration check: no latch, loop, undriven or doubly driven net
ELAB_RUN   = $(GATESYN) lint --rules chip --no-latches --top

# Lint on every shipped build
LINT_VERILATOR = $(VERILATOR) --lint-only -Wall -Wno-fatal --assert rtl/lint/verilator.vlt
LINT_SLANG     = $(SLANG) --quiet --error-limit=50

export SIM_RUN POPPY VERILATOR SIM_KINDS SBY

# Synthesis of one top: gatesyn under a memory cap, threads shared with others
SYNTH_RUN       = tools/run_synth
SYNTH_THREADS  ?= 2
SYNTH_MEMORY_KB ?= 6291456

export SYNTH_THREADS SYNTH_MEMORY_KB GATESYN

# Layout of one unit: the stock OpenROAD flow with laypnr as its OpenROAD,
# then eqcheck on the routed netlist
PNR_RUN          = tools/run_pnr
PNR_OPENROAD_EXE ?= laypnr
EQCHECK          ?= eqcheck

export PNR_OPENROAD_EXE EQCHECK

# One test on a synthesized netlist, four states from X, with the kit's cells
GATE_RUN = tools/run_gate
