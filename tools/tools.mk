# =============================================================================
# tools.mk
# Team tool commands for the Makefile
# =============================================================================

# simulator
# Build and output threads are capped at one. The default of one per core added about a third to the
# CPU time of a short top-level run, and make -j already keeps every core busy.
SIM          ?= poppy sim --threads 1 --build-threads 1
SIM_FILES     = -F $(1)
SIM_TOP       = --top $(1)
SIM_SEED      = --seed $(1)
SIM_RAND_INIT = --two-state=random:$(1) --two-state-module $(2)

# lint
VERILATOR_LINT ?= verilator --lint-only -Wall --timing
SLANG          ?= slang

# elaboration check by synthesis
ELAB = gatesyn lint --rules chip --no-latches
ELAB_MACROS = $(foreach model,$(1),--ours $(model))
ELAB_PARAMS = $(1)
SIM_ELAB ?= poppy elab

include tools/synth.mk
