# =============================================================================
# cov.mk
# Line and branch coverage of the test list
# =============================================================================

COV_BUILD   ?= $(BUILD_DIR)/cov
COV_LIST    ?= dv/tests.list
COV_JOBS    ?= $(shell nproc)
COV_THREADS ?= 2
COV_MIN     ?= 90
COV_ONLY    ?=

# Tests not rebuilt under Verilator, with the reason in doc/coverage.rst. The target runs them in
# the simulator instead, and their cover points count from those runs, which must pass. Beside the
# test target in one make call, the run is made once in its folder and counts for both.
COV_SKIP        ?= top_link_stress top_link_stress_18 top_failover model_ranging \
                   model_ranging_reset model_ranging_random

# Tests with the status known fail, so their runs are never merged and are left out.
COV_KNOWN       ?= skip

VERILATOR_COV ?= verilator

COV_FLAGS      = --binary --timing --assert --coverage-line --coverage-user \
                 --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style

# The default -Os took 9 to 16 minutes to compile the top-level testbench. -O1 on the per-cycle
# code builds it in about 5 CPU minutes and runs it as fast.
COV_MAKE_FLAGS  = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(COV_CCACHE)

# Builds of every other top, and the reduced builds (-G), run for seconds, so their model code is
# compiled at -O0, in about half the time. A run leaves the same coverage data at either level.
COV_QUICK_FLAGS = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(COV_CCACHE)
COV_OPTIMIZE   ?= ftr_tb_top tb_servo

# Every build compiles the same Verilator runtime library, about 30 CPU seconds, so builds take it
# from a compiler cache of their own where ccache is installed.
COV_CCACHE ?= $(shell command -v ccache)

.PHONY: coverage coverage-report

COV_REPORT = $(PYTHON) cov/cov_report.py --build $(COV_BUILD) --rtl $(RTL_FLIST) --min $(COV_MIN) \
             --exclusions cov/exclusions.txt --plan doc/verification.rst --list $(COV_LIST)

# The report also runs after a failed test, and the target then exits with the runner's status.
coverage: ted-ndv-gen load-cases model-cases
	@mkdir -p $(COV_BUILD)
	@CCACHE_DIR=$(abspath $(COV_BUILD))/ccache \
	  $(PYTHON) cov/cov_run.py --list $(COV_LIST) --build $(COV_BUILD) \
	  --jobs $(COV_JOBS) --threads $(COV_THREADS) --models "$(SIM_MODELS)" \
	  --verilator "$(VERILATOR_COV) $(COV_FLAGS)" --optimize "$(COV_OPTIMIZE)" \
	  --make-flags "$(COV_MAKE_FLAGS)" --quick-flags "$(COV_QUICK_FLAGS)" \
	  $(if $(COV_ONLY),--only $(COV_ONLY)) \
	  --skip "$(COV_SKIP)" $(if $(filter skip,$(COV_KNOWN)),--skip-known) \
	  --shared-build $(BUILD_DIR)/tests --run-id $(RUN_ID); \
	status=$$?; \
	$(COV_REPORT) && exit $$status

coverage-report:
	@$(COV_REPORT)
