# =============================================================================
# formal.mk
# Proof targets, included by the Makefile
# =============================================================================

FORMAL_GOAL := $(.DEFAULT_GOAL)
FORMAL_MK   := $(lastword $(MAKEFILE_LIST))

BUILD_DIR       ?= build
FORMAL_BUILD    ?= $(BUILD_DIR)/formal
FORMAL_TIMEOUT  ?= 1800
NPROC           ?= $(shell nproc)

# proofs: sby file and task, longest first by CPU time
FORMAL_PROOFS := \
  ftr_grant:order \
  ftr_grant:reach \
  ftr_rpt_apb:progress \
  ftr_rpt_apb:progress_8 \
  ftr_grant:control \
  ftr_rpt_apb:safety \
  ftr_rpt_apb:reset_error \
  ftr_sym_merge:prove \
  ftr_deadline_time:prove \
  ftr_fifo:depth4 \
  ftr_fifo:depth3 \
  ftr_div:wide_num \
  ftr_div:wide_quo \
  ftr_deadline_time:reach

# proofs that fail on the current design; they run and print but do not fail the target
FORMAL_KNOWN :=

FORMAL_NAMES   := $(subst :,-,$(FORMAL_PROOFS) $(FORMAL_KNOWN))
FORMAL_RESULTS := $(FORMAL_NAMES:%=$(FORMAL_BUILD)/%.result)

# proofs side by side in the caller's job slots, or on every core when make was given no -j
FORMAL_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC))

.PHONY: formal

# Every proof runs, and the target fails unless every one of them passed.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@$(MAKE) -s --no-print-directory -f $(FORMAL_MK) $(FORMAL_JOBS) BUILD_DIR=$(BUILD_DIR) \
	  $(FORMAL_RESULTS) || true
	@fail=0; for proof in $(subst :,-,$(FORMAL_PROOFS)); do \
	  result=$(FORMAL_BUILD)/$$proof.result; \
	  if [ -f $$result ]; then cat $$result; else printf '%-8s %-22s\n' MISSING $$proof; fi; \
	  grep -q '^PASS' $$result 2>/dev/null || fail=1; \
	done; \
	for proof in $(subst :,-,$(FORMAL_KNOWN)); do \
	  printf 'known    '; cat $(FORMAL_BUILD)/$$proof.result 2>/dev/null || echo "MISSING $$proof"; \
	done; exit $$fail

# A proof that gives no answer within FORMAL_TIMEOUT is a failure.
$(FORMAL_BUILD)/%.result:
	@name=$*; file=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	out=$(abspath $(FORMAL_BUILD))/$$name; \
	start=$$(date +%s); \
	( cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$out $$file.sby $$task ) > $$out.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$out.log | tail -1); \
	if [ $$code -eq 124 ]; then verdict=TIMEOUT; elif [ -z "$$verdict" ]; then verdict=ERROR; fi; \
	if [ $$code -ne 0 ] && [ "$$verdict" = PASS ]; then verdict=ERROR; fi; \
	printf '%-8s %-22s %4d s\n' $$verdict $$name $$seconds > $$out.result

# keep the including Makefile's default goal
.DEFAULT_GOAL := $(FORMAL_GOAL)
