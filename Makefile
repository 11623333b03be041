# =============================================================================
# Makefile : lint, test, coverage, formal, elab, synth, layout and model targets
# =============================================================================

SHELL  := /bin/bash
BUILD  ?= build
SIMS   ?= $(SIM_KINDS)
JOBS   ?= $(shell nproc)
TESTS  ?= .
ALL    ?= 0

include tools/tools.mk

# Shipped builds: top module and its file lists, comma-separated
SHIPPED = tsy_link_agent:rtl/tsy_link_agent.f \
          tsy_ptable:rtl/common.f,rtl/ptable.f \
          tsy_ctrl:rtl/common.f,rtl/ctrl.f \
          tsy_mesh_if:rtl/common.f,rtl/mesh_if.f \
          tsy_tcache:rtl/common.f,rtl/tcache.f \
          tsy_hfilter:rtl/common.f,rtl/hfilter.f \
          tsy_scb:rtl/scb.f


.PHONY: all lint test elab synth ramcheck pnr gate model sim mutants coverage formal clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# A non-zero exit of either tool fails the target as well as a message line,
# because a crash, a kill or a missing binary can leave a log without one.
lint:
	@status=0; for b in $(SHIPPED); do \
	  top=$${b%%:*}; lists=$$(echo $${b#*:} | sed 's/^/-f /; s/,/ -f /g'); \
	  log=$(BUILD)/lint.$$top; \
	  echo "lint $$top (verilator)"; \
	  code=0; $(LINT_VERILATOR) $$lists --top-module $$top > $$log.verilator.log 2>&1 || code=$$?; \
	  grep -E '^%(Warning|Error)' $$log.verilator.log && status=1; \
	  if [ $$code -ne 0 ]; then \
	    tail -n 5 $$log.verilator.log; \
	    echo "lint $$top: verilator exited with $$code, see $$log.verilator.log"; status=1; \
	  fi; \
	  echo "lint $$top (slang)"; \
	  code=0; $(LINT_SLANG) $$lists --top $$top > $$log.slang.log 2>&1 || code=$$?; \
	  grep -E '(^|: )(warning|error|fatal): ' $$log.slang.log && status=1; \
	  if [ $$code -ne 0 ]; then \
	    tail -n 5 $$log.slang.log; \
	    echo "lint $$top: slang exited with $$code, see $$log.slang.log"; status=1; \
	  fi; \
	done; \
	exit $$status
lint: | $(BUILD)

# -----------------------------------------------------------------------------
# Tests in both simulators
# -----------------------------------------------------------------------------
# CI's selection of runs, or every seed in every simulator with ALL=1
test: | $(BUILD)
	ALL=$(ALL) dv/bin/run_tests $(BUILD)/test "$(SIMS)" $(JOBS) "$(TESTS)"

# One testbench in one simulator: make sim TB=name SIM=fourstate
sim: | $(BUILD)
	dv/bin/run_tests $(BUILD)/sim "$(or $(SIM),$(firstword $(SIM_KINDS)))" 1 "^$(TB)$$"

# -----------------------------------------------------------------------------
# Elaboration by the synthesis reader
# -----------------------------------------------------------------------------
elab: | $(BUILD)
	@set -e; for b in $(SHIPPED); do \
	  top=$${b%%:*}; lists=$$(echo $${b#*:} | sed 's/^/-f /; s/,/ -f /g'); \
	  echo "elab $$top"; \
	  $(ELAB_RUN) $$top $$lists; \
	done

# -----------------------------------------------------------------------------
# Synthesis at 450 MHz, slow corner: each unit alone, then the whole top
# -----------------------------------------------------------------------------
SYNTH_UNITS = tsy_cxs_port tsy_flit_packer tsy_rx_buffer tsy_router \
              tsy_link_agent tsy_mesh_if tsy_tcache tsy_hfilter tsy_ptable \
              tsy_req_tracker tsy_req_engine tsy_token_arrival tsy_ctrl
SYNTH_TOP   = tsy_scb
SYNTH_SDC   = syn/tsy_scb.sdc
SYNTH_RAMS  = syn/ram

synth: | $(BUILD)
	@status=0; for top in $(SYNTH_UNITS); do \
	  $(SYNTH_RUN) $$top $(BUILD)/synth/$$top $(SYNTH_SDC) rtl/scb.f $(SYNTH_RAMS) || status=1; \
	done; \
	$(SYNTH_RUN) $(SYNTH_TOP) $(BUILD)/synth/$(SYNTH_TOP) $(SYNTH_SDC) rtl/scb.f $(SYNTH_RAMS) \
	  $(SYNTH_UNITS) || status=1; \
	syn/check_timing.py $(BUILD)/synth syn/known_misses.txt $(SYNTH_UNITS) $(SYNTH_TOP) \
	  > $(BUILD)/synth/timing.txt || status=1; \
	cat $(BUILD)/synth/timing.txt; \
	exit $$status

# -----------------------------------------------------------------------------
# RAM wrappers: the synthesis versions on macro models against the behavioural
# ones, same stimulus and same read signatures
# -----------------------------------------------------------------------------
RAMCHECK_SEEDS ?= 1 2

ramcheck: | $(BUILD)
	@rm -rf $(BUILD)/ramcheck/rtl/results $(BUILD)/ramcheck/syn/results; \
	for build in rtl syn; do for sim in $(SIM_KINDS); do \
	  $(SIM_RUN) $$sim ram_$$build tb_ram_wrap syn/ramcheck/tb_ram_wrap_$$build.f \
	    $(BUILD)/ramcheck/$$build "$(RAMCHECK_SEEDS)"; \
	done; done; \
	syn/ramcheck/check_ramcheck.py $(BUILD)/ramcheck "$(SIM_KINDS)" "$(RAMCHECK_SEEDS)"

# -----------------------------------------------------------------------------
# Layout: each unit synthesized, placed, routed at two corners and proved
# -----------------------------------------------------------------------------
# The whole instance is far past what one run can lay out, so every unit runs
# alone, one after another. The token cache and the home filter are cut to
# 4K lines.
PNR_UNITS  = tsy_cxs_port tsy_ctrl tsy_ptable tsy_router tsy_flit_packer \
             tsy_rx_buffer tsy_mesh_if tsy_token_arrival tsy_req_engine \
             tsy_hfilter tsy_tcache tsy_req_tracker tsy_link_agent
PNR_CONFIG = syn/pnr/config.mk
NUM_CORES ?= 4

PNR_PARAMETERS_tsy_tcache  = LINES=4096
PNR_PARAMETERS_tsy_hfilter = LINES=4096

pnr: | $(BUILD)
	@status=0; \
	$(foreach top,$(PNR_UNITS),PNR_PARAMETERS='$(PNR_PARAMETERS_$(top))' NUM_CORES=$(NUM_CORES) \
	  $(PNR_RUN) $(top) $(BUILD)/pnr/$(top) $(SYNTH_SDC) rtl/scb.f $(SYNTH_RAMS) $(PNR_CONFIG) \
	  || status=1;) \
	syn/pnr/check_pnr.py $(BUILD)/pnr $(PNR_UNITS) > $(BUILD)/pnr/figures.txt || status=1; \
	cat $(BUILD)/pnr/figures.txt; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate level: netlists in their own testbenches, started from X
# -----------------------------------------------------------------------------
# The CXS port runs its traffic test and the whole bridge its smoke test, with
# both token arrays at the size that the layout takes. A netlist is made again
# only when the RTL, the synthesis RAM wrappers or the constraints change.
GATE_DIR      = $(BUILD)/gate
GATE_SEED     = 1
GATE_LINES    = 4096
GATE_SOURCES  = $(shell find rtl $(SYNTH_RAMS) -name '*.sv' -o -name '*.svh' -o -name '*.f') \
                $(SYNTH_SDC) $(SYNTH_RUN)
GATE_CXS_NET  = $(GATE_DIR)/tsy_cxs_port/netlist.v
GATE_SCB_NET  = $(GATE_DIR)/tsy_scb/netlist.v
GATE_SCB_ARGS = TC_LINES_INST=$(GATE_LINES) HF_LINES_INST=$(GATE_LINES)

# The whole top at 4,096 lines ran out of the default 6 GiB of synthesis
# memory while its tag arrays were flops, and has not been measured since.
GATE_SCB_MEMORY_KB = 14680064

$(GATE_CXS_NET): $(GATE_SOURCES) | $(BUILD)
	$(SYNTH_RUN) tsy_cxs_port $(@D) $(SYNTH_SDC) rtl/scb.f $(SYNTH_RAMS) || { rm -f $@; exit 1; }

$(GATE_SCB_NET): $(GATE_SOURCES) | $(BUILD)
	SYNTH_PARAMETERS='$(GATE_SCB_ARGS)' SYNTH_MEMORY_KB=$(GATE_SCB_MEMORY_KB) $(SYNTH_RUN) tsy_scb $(@D) $(SYNTH_SDC) rtl/scb.f \
	  $(SYNTH_RAMS) $(SYNTH_UNITS) || { rm -f $@; exit 1; }

gate: $(GATE_CXS_NET) $(GATE_SCB_NET)
	@status=0; \
	$(GATE_RUN) $(GATE_CXS_NET) syn/pnr/gate_cxs.f tb_cxs_link \
	  $(GATE_DIR)/cxs_traffic.log $(GATE_SEED) +test=traffic || status=1; \
	$(GATE_RUN) $(GATE_SCB_NET) syn/pnr/gate_scb.f tb_scb_smoke \
	  $(GATE_DIR)/scb_smoke.log $(GATE_SEED) +define+SCB_NETLIST_LINES=$(GATE_LINES) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Mutants: one-line faults applied to copies, each run against its test
# -----------------------------------------------------------------------------
mutants: | $(BUILD)
	dv/mutants/run_mutants.py $(BUILD)/mutants $(JOBS)

# -----------------------------------------------------------------------------
# Line, branch and cover point coverage of the make test run
# -----------------------------------------------------------------------------
# Every Verilator build of make test records coverage, so this target only
# merges and checks what the test runs wrote.
coverage: | $(BUILD)
	dv/bin/coverage_summary $(BUILD)/test --jobs $(JOBS) | tee $(BUILD)/coverage.txt; \
	  exit $${PIPESTATUS[0]}

# -----------------------------------------------------------------------------
# Formal proofs: every task of dv/formal/*/*.sby, each under a wall-clock limit
# -----------------------------------------------------------------------------
formal: | $(BUILD)
	dv/formal/run_formal $(BUILD)/formal $(JOBS)

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
MODELS = $(wildcard dv/model/*.m)

model: | $(BUILD)
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@set -e; mkdir -p $(BUILD)/model; for m in $(MODELS); do \
	  n=$$(basename $$m .m); \
	  echo "model $$n"; \
	  $(RUMUR) --output $(BUILD)/model/$$n.c $$m; \
	  $(MODEL_CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$n; \
	done

$(BUILD):
	mkdir -p $(BUILD)

clean:
	rm -rf $(BUILD)
