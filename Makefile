# =============================================================================
# Makefile
# Lint, elaboration, tests and model runs
# =============================================================================

include tools/tools.mk
include formal/formal.mk

BUILD_DIR ?= build
PYTHON    ?= python3
SEED      ?= 1
ARGS      ?=

# The test and coverage targets of one make call share the simulator runs that both need.
RUN_ID    := $(shell date +%s%N)

# shipped builds: name, parameters
BUILDS       := full single_link reduced
PARAMS_full        := -GCHANNELS=32 -GLINKS=2
PARAMS_single_link := -GCHANNELS=32 -GLINKS=1
PARAMS_reduced     := -GCHANNELS=4 -GLINKS=2

RTL_FLIST := rtl/ftr_top.f
SIM_MODELS := rtl/common/sim/fakeram_256x64.sv

.PHONY: all lint lint-format elab test test-sims sim sim-one build-one lint-one model-test model-budget model-cases ranging-bias ranging-sweep soft-sweep e0-sweep \
        ted-ndv ted-ndv-gen mutants mutants-prove load-cases clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

# every RTL and checker file must be as the formatter writes it
FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*/*.sv))
VERIBLE_FORMAT ?= verible-verilog-format

lint: lint-format
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  $(MAKE) -s lint-one FLIST=$(RTL_FLIST) TOP=ftr_top LINT_PARAMS="$$($(MAKE) -s params-$$b)"; \
	done

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: no $(VERIBLE_FORMAT) on PATH"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 \
	    || { echo "lint: $$file differs from the formatter's output"; status=1; }; \
	done; exit $$status

params-%:
	@echo "$(PARAMS_$*)"

lint-one:
	$(VERILATOR_LINT) rtl/lint/waivers.vlt -F $(FLIST) $(SIM_MODELS) --top-module $(TOP) $(LINT_PARAMS)
	$(SLANG) -q -F $(FLIST) $(SIM_MODELS) --top $(TOP) $(LINT_PARAMS)

# =============================================================================
# Elaboration by synthesis
# =============================================================================

elab:
	@set -e; mkdir -p $(BUILD_DIR)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(ELAB) --top ftr_top $(call ELAB_MACROS,$(SIM_MODELS)) \
	    $(call ELAB_PARAMS,$$($(MAKE) -s params-$$b)) -F $(RTL_FLIST) \
	    > $(BUILD_DIR)/elab/$$b.log 2>&1 || { tail -40 $(BUILD_DIR)/elab/$$b.log; exit 1; }; \
	done

# =============================================================================
# Simulation
# =============================================================================

# The model's own tests run beside the simulations, which do not wait for them.
test: model-test ted-ndv test-sims

test-sims: model-cases load-cases
	$(PYTHON) dv/run_tests.py --list dv/tests.list --build $(BUILD_DIR)/tests --run-id $(RUN_ID)

sim: load-cases $(if $(filter model_ranging%,$(TEST)),model-cases)
	$(PYTHON) dv/run_tests.py --list dv/tests.list --build $(BUILD_DIR)/tests --only $(TEST)

sim-one:
	@mkdir -p $(BUILD)
	cd $(BUILD) && $(SIM) $(call SIM_FILES,$(abspath $(FLIST))) $(abspath $(SIM_MODELS)) \
	  $(call SIM_TOP,$(TOP)) $(call SIM_SEED,$(SEED)) \
	  $(if $(DUT),$(call SIM_RAND_INIT,$(SEED),$(DUT))) $(ARGS)

build-one:
	$(SIM_ELAB) $(call SIM_FILES,$(abspath $(FLIST))) $(abspath $(SIM_MODELS)) $(call SIM_TOP,$(TOP))

mutants: ted-ndv-gen load-cases
	$(PYTHON) dv/mutants/mutate.py run

# equivalence proofs of dv/mutants/equivalent.tsv alone, IDS=M35 for one row
mutants-prove:
	$(PYTHON) dv/mutants/mutate.py prove $(IDS)

# full-load and report latency cases, too large to commit
LOAD_CASES_STAMP := build/cases/.written

load-cases: $(LOAD_CASES_STAMP)

$(LOAD_CASES_STAMP): dv/tb/load_cases.py $(wildcard dv/model/ftr_model/*.py)
	$(PYTHON) dv/tb/load_cases.py --out build/cases
	@touch $@

# report latency per grant shape over arrival positions, outside make test
.PHONY: latency-sweep
latency-sweep:
	$(PYTHON) dv/tb/latency_sweep.py write --out $(BUILD_DIR)/sweep
	$(PYTHON) dv/run_tests.py --list $(BUILD_DIR)/sweep/sweep.list --build $(BUILD_DIR)/sweep/runs
	$(PYTHON) dv/tb/latency_sweep.py table --out $(BUILD_DIR)/sweep

# =============================================================================
# Reference model
# =============================================================================

model-test:
	$(PYTHON) -m pytest -q dv/model/tests

model-budget:
	$(PYTHON) dv/model/budget.py --build $(BUILD_DIR)/model

# noise-free ranging bias of the RTL per roll-off, from the verbose reports
ranging-bias:
	$(MAKE) -s sim TEST=model_rolloff_bias
	$(PYTHON) dv/model/ranging_bias.py dv/tests/cases/model_rolloff_bias \
	  $(BUILD_DIR)/tests/model_rolloff_bias/sim.log

# ranging cases of 2,000 bursts each, written at test time and never committed
RANGING_CASES := ranging ranging_reset ranging_random

# pooled ranging RMS of the RTL and the float model over seeds 1 to SEEDS of one ranging case
RANGING_CASE ?= ranging_reset
SEEDS ?= 10

ranging-sweep:
	$(PYTHON) dv/model/ranging_sweep.py $(RANGING_CASE) --seeds $(SEEDS) --build $(BUILD_DIR)

# soft symbols of the RTL beside the float receiver's, 60 dB bursts of each detector and modulation
soft-sweep:
	$(PYTHON) dv/model/soft_sweep.py --build $(BUILD_DIR)

# noise-free burst RMS soft error of the float receiver against the e0 rows
e0-sweep:
	$(PYTHON) dv/model/e0_sweep.py --build $(BUILD_DIR) $(ARGS)

model-cases:
	@set -e; for c in $(RANGING_CASES); do \
	  $(PYTHON) dv/model/make_case.py $$c --out build/model/cases/$$c; \
	done

# detector delay variance of the RTL loop against the float model, same noise draws
# The stimulus does not depend on the RTL, so it is written again only when the model changes.
TED_NDV_STIMULUS := build/model/ted/float_ndv.txt

ted-ndv-gen: $(TED_NDV_STIMULUS)

$(TED_NDV_STIMULUS): dv/model/ted_ndv.py $(wildcard dv/model/ftr_model/*.py)
	$(PYTHON) dv/model/ted_ndv.py gen > /dev/null

ted-ndv: ted-ndv-gen
	@mkdir -p $(BUILD_DIR)/ted_ndv/tau
	$(MAKE) -s sim-one TOP=ftr_ted_ndv_tb FLIST=dv/unit/ted/ted_ndv.f SEED=1 \
	  BUILD=$(BUILD_DIR)/ted_ndv \
	  ARGS="+ndv_dir=$(abspath build)/model/ted +out_dir=$(abspath $(BUILD_DIR))/ted_ndv/tau"
	$(PYTHON) dv/model/ted_ndv.py compare $(BUILD_DIR)/ted_ndv/tau

clean:
	rm -rf $(BUILD_DIR)

include syn/syn.mk
include syn/pnr.mk
include cov/cov.mk
