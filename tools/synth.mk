# =============================================================================
# synth.mk
# Synthesis command for the syn targets
# =============================================================================

SYNTH         ?= gatesyn
SYNTH_SCRIPT  ?= tools/synth.tcl
SYNTH_THREADS ?= 3

# $(call SYNTH_RUN,top,out dir,sdc,file lists,files,parameters,resets,kept modules)
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT) \
  "top=$(1)" \
  "out=$(2)" \
  "stages=$(2)/stages" \
  "sdc=$(3)" \
  "flists=$(4)" \
  "files=$(5)" \
  "params=$(6)" \
  "libdirs=$(SYN_LIBDIRS)" \
  "libs=$(SYN_LIBS)" \
  "lefs=$(SYN_LEFS)" \
  "dont_use=$(SYN_DONT_USE)" \
  "resets=$(7)" \
  "keep=$(8)" \
  "threads=$(SYNTH_THREADS)"

# slack that a build for speed would leave, from the log; empty where the clock is tight or missed
SYNTH_SPEED_SLACK = sed -n 's/.*FLOW-041.* some \([0-9-]*\) ps to spare.*/\1/p'
