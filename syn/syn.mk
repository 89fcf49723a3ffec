# =============================================================================
# syn.mk
# Synthesis of the full block and of each unit
# =============================================================================

SYN_DIR      ?= $(BUILD_DIR)/syn
SYN_TOP_SDC  ?= syn/ftr_top.sdc
SYN_UNIT_SDC ?= syn/ftr_unit.sdc
SYN_PARAMS   ?= CHANNELS=32 LINKS=2

SYN_UNITS := ftr_tlink ftr_tdelay ftr_servo ftr_tbase ftr_ingest ftr_mf ftr_pdet ftr_grant \
             ftr_interp ftr_carrier ftr_ted ftr_sym_merge ftr_rpt

# Parts of a unit that synthesis keeps as modules of their own, so that layout can prove each
# routed part against its RTL. ftr_tbase is too large for one flat proof.
SYN_PARTS_ftr_tbase = ftr_tbase_nco ftr_tbase_strobe ftr_tbase_core ftr_tbase_grant \
                      ftr_tbase_sync ftr_tbase_anchor

# reset inputs by top
SYN_RESETS         = rst_n
SYN_RESETS_ftr_rpt = rst_n presetn
SYN_RESETS_ftr_top = rst_n presetn

# =============================================================================
# Platform
# =============================================================================

# slow corner, RVT cells, RAM macros last
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB  = $(ASAP7_DIR)/lib/NLDM

SYN_CELL_LIBS = AO_RVT_SS_nldm_211120.lib.gz \
                INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz \
                SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS    = fakeram_256x64

SYN_LIBS     = $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(SYN_CELL_LIBS)) \
               $(foreach macro,$(SYN_MACROS),$(ASAP7_LIB)/$(macro).lib)
SYN_LEFS     = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
               $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# =============================================================================
# Sources
# =============================================================================

# Submodules are found by file name in these folders.
SYN_LIBDIRS  = rtl rtl/common
SYN_PACKAGES = $(wildcard rtl/ftr_*_pkg.sv)

SYN_RTL_STATE = $(shell git rev-parse --short HEAD)$(if $(shell git status --porcelain -- rtl),\
                with uncommitted RTL changes)

SYN_FORMAT = "%-12s %8s %7s %6s %10s %9s %9s  %s -> %s\n"
SYN_HEADER = printf $(SYN_FORMAT) top cells flops macros area_um2 slack_ps speed_ps \
               "worst path start" end

# $(call SYN_ROW,out dir): one table row from a run's summary and log
SYN_ROW = read -r top cells flops macros area slack start end < $(1)/summary.txt; \
          speed=$$($(SYNTH_SPEED_SLACK) $(1)/synth.log); \
          printf $(SYN_FORMAT) $$top $$cells $$flops $$macros $$area $$slack "$${speed:--}" \
            "$$start" "$$end"

# $(call SYN_CHECK,out dir): fails a run whose worst slack is negative or unreadable
SYN_CHECK = awk 'NR == 1 { read = $$6 ~ /^-?[0-9]+(\.[0-9]+)?$$/; slack = $$6 + 0; top = $$1 } \
  END { if (!read) { print "synthesis: no slack in " FILENAME; exit 1 } \
    if (slack < 0) { printf "synthesis: %s misses the clock by %.1f ps\n", top, -slack; exit 1 } }' \
  $(1)/summary.txt

.PHONY: synth synth-units synth-platform

synth-platform:
	@test -d "$(ASAP7_LIB)" || { echo "synthesis: no ASAP7 platform at $(ASAP7_DIR)"; exit 1; }

# =============================================================================
# Full block
# =============================================================================

synth: synth-platform
	@rm -rf $(SYN_DIR)/full
	@mkdir -p $(SYN_DIR)/full
	@echo "synth ftr_top $(SYN_PARAMS)"
	@$(call SYNTH_RUN,ftr_top,$(SYN_DIR)/full,$(SYN_TOP_SDC),rtl/ftr_top.f,$(SYN_PACKAGES),\
	  $(SYN_PARAMS),$(SYN_RESETS_ftr_top)) > $(SYN_DIR)/full/synth.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/full/synth.log; exit 1; }
	@{ echo "# rtl $(SYN_RTL_STATE)"; \
	   echo "# $(SYN_PARAMS), constraints $(SYN_TOP_SDC)"; \
	   $(SYN_HEADER); $(call SYN_ROW,$(SYN_DIR)/full); } > $(SYN_DIR)/full.txt
	@cat $(SYN_DIR)/full.txt
	@$(call SYN_CHECK,$(SYN_DIR)/full)

# =============================================================================
# Units alone
# =============================================================================

synth-unit-%: synth-platform
	@rm -rf $(SYN_DIR)/units/$*
	@mkdir -p $(SYN_DIR)/units/$*
	@echo "synth $*"
	@test -f rtl/$*.sv \
	  || { echo "synthesis: rtl/$*.sv not found" | tee $(SYN_DIR)/units/$*/synth.log; exit 1; }
	@$(call SYNTH_RUN,$*,$(SYN_DIR)/units/$*,$(SYN_UNIT_SDC),rtl/ftr_if.f,$(SYN_PACKAGES) rtl/$*.sv,,\
	  $(or $(SYN_RESETS_$*),$(SYN_RESETS)),$(SYN_PARTS_$*)) > $(SYN_DIR)/units/$*/synth.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/units/$*/synth.log; exit 1; }
	@$(call SYN_CHECK,$(SYN_DIR)/units/$*)

synth-units: synth-platform
	@mkdir -p $(SYN_DIR)/units
	@{ echo "# rtl $(SYN_RTL_STATE)"; echo "# constraints $(SYN_UNIT_SDC)"; $(SYN_HEADER); } \
	  > $(SYN_DIR)/units.txt
	@status=0; for unit in $(SYN_UNITS); do \
	  if $(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) synth-unit-$$unit; then \
	    { $(call SYN_ROW,$(SYN_DIR)/units/$$unit); } >> $(SYN_DIR)/units.txt; \
	  elif [ -f $(SYN_DIR)/units/$$unit/summary.txt ]; then \
	    { $(call SYN_ROW,$(SYN_DIR)/units/$$unit); } | sed 's/$$/  (missed)/' >> $(SYN_DIR)/units.txt; \
	    status=1; \
	  else \
	    printf "%-12s failed, see %s\n" $$unit $(SYN_DIR)/units/$$unit/synth.log \
	      >> $(SYN_DIR)/units.txt; \
	    status=1; \
	  fi; \
	done; cat $(SYN_DIR)/units.txt; exit $$status
