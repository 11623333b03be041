# =============================================================================
# Makefile : lint, test, elab and model targets
# =============================================================================

BUILD  ?= build
SIMS   ?= poppy verilator
JOBS   ?= $(shell nproc)
TESTS  ?= .

include tools/tools.mk

# Shipped builds: top module and its file lists, comma-separated
SHIPPED = tsy_link_agent:rtl/tsy_link_agent.f \
          tsy_ptable:rtl/common.f,rtl/ptable.f \
          tsy_ctrl:rtl/common.f,rtl/ctrl.f \
          tsy_mesh_if:rtl/common.f,rtl/mesh_if.f \
          tsy_tcache:rtl/common.f,rtl/tcache.f \
          tsy_hfilter:rtl/common.f,rtl/hfilter.f \
          tsy_scb:rtl/scb.f


.PHONY: all lint test elab model sim mutants clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@set -e; for b in $(SHIPPED); do \
	  top=$${b%%:*}; lists=$$(echo $${b#*:} | sed 's/^/-f /; s/,/ -f /g'); \
	  echo "lint $$top (verilator)"; \
	  $(LINT_VERILATOR) $$lists --top-module $$top > $(BUILD)/lint.$$top.verilator.log 2>&1 || true; \
	  if grep -E '^%(Warning|Error)' $(BUILD)/lint.$$top.verilator.log; then exit 1; fi; \
	  echo "lint $$top (slang)"; \
	  $(LINT_SLANG) $$lists --top $$top; \
	done
lint: | $(BUILD)

# -----------------------------------------------------------------------------
# Tests in both simulators
# -----------------------------------------------------------------------------
test: | $(BUILD)
	dv/bin/run_tests $(BUILD)/test "$(SIMS)" $(JOBS) "$(TESTS)"

# One testbench: make sim TB=name SIM=poppy SEED=1
sim: | $(BUILD)
	dv/bin/run_tests $(BUILD)/sim "$(or $(SIM),poppy)" 1 "^$(TB)$$"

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
# Mutants: one-line faults applied to copies, each run against its test
# -----------------------------------------------------------------------------
mutants: | $(BUILD)
	dv/mutants/run_mutants.py $(BUILD)/mutants $(JOBS)

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
MODELS = $(wildcard dv/model/*.m)

model: | $(BUILD)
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
