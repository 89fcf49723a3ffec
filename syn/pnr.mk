# =============================================================================
# pnr.mk
# Layout of each unit on ASAP7
# =============================================================================

include tools/pnr.mk

PNR_DIR    ?= $(BUILD_DIR)/pnr
PNR_UNITS  ?= $(SYN_UNITS)
PNR_CORES  ?= 3
PNR_JOBS   ?= $(shell n=$$(( $$(nproc) / $(PNR_CORES) )); echo $$(( n > 0 ? n : 1 )))
PNR_CONFIG  = $(abspath syn/layout/config.mk)
PNR_SDC     = $(abspath $(SYN_UNIT_SDC))

# Die side in um: the synthesized area at 45% of the die, or one port bit per track on M4 and M5
# with 25% to spare, whichever is larger.
PNR_UTILIZATION = 0.45
PNR_PIN_SIDE    = 0.015

# $(call PNR_DIE_SIDE,netlist,synthesis summary)
PNR_DIE_SIDE = awk -v util=$(PNR_UTILIZATION) -v per_pin=$(PNR_PIN_SIDE) \
  'FNR == NR && /^ *(input|output) / { width = 1; \
     if ($$2 ~ /^\[/) { split(substr($$2, 2, length($$2) - 2), range, ":"); \
       width = range[1] - range[2] + 1 } pins += width; next } \
   FNR != NR { area = $$5 } \
   END { side = sqrt(area / util); if (pins * per_pin > side) side = pins * per_pin; \
     printf "%d\n", side + 5 }' $(1) $(2)

# clocks that the equivalence proof counts
PNR_CLOCKS         = clk
PNR_CLOCKS_ftr_rpt = clk pclk

PNR_RESULTS = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
PNR_REPORTS = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base

PNR_FORMAT = "%-12s %7s %6s %9s %5s %9s %8s %9s %8s %6s %6s  %-7s %s\n"
PNR_HEADER = printf $(PNR_FORMAT) unit cells macros unrouted drc setup_wc hold_wc setup_bc hold_bc \
               ports wall_m result equivalence

.PHONY: pnr pnr-platform pnr-table

pnr-platform:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: no layout flow at FLOW_HOME=$(FLOW_HOME)"; exit 1; }

# =============================================================================
# One unit
# =============================================================================

pnr-layout-%: pnr-platform
	@$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) synth-unit-$*
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*"
	@side=$$($(call PNR_DIE_SIDE,$(SYN_DIR)/units/$*/netlist.v,$(SYN_DIR)/units/$*/summary.txt)); \
	  echo "pnr $*: die $$side um square" > $(PNR_DIR)/$*/flow.log; \
	  $(call ROUTER_FLOW,$(abspath $(PNR_DIR)/$*),$(PNR_CONFIG),\
	    PNR_UNIT=$* PNR_NETLIST=$(abspath $(SYN_DIR)/units/$*/netlist.v) PNR_SDC=$(PNR_SDC) \
	    PNR_DIE_SIDE=$$side PNR_HIERARCHICAL=$(if $(SYN_PARTS_$*),1,0) NUM_CORES=$(PNR_CORES),finish) \
	    >> $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }

# $(call PNR_ROW,unit): one table row from the unit's layout summary
PNR_ROW = summary=$(call PNR_REPORTS,$(1))/unit_summary.txt; \
  equiv=$$(sed -n '1s/, exit.*//p' $(PNR_DIR)/$(1)/equiv/result.txt 2>/dev/null); \
  wall=$$(awk '{ total += $$2 } END { if (NR) printf "%.1f", total / 60; else print "-" }' \
    $(PNR_DIR)/$(1)/wall.txt 2>/dev/null); \
  if [ -f $$summary ]; then \
    awk -v unit=$(1) -v format=$(PNR_FORMAT) -v equiv="$${equiv:-not run}" -v wall="$${wall:--}" \
      '{ value[$$1] = $$2 } \
       END { ok = value["unrouted"] == "0" && value["drc"] == "0" && value["port_delay_lines"] == "0"; \
         split("setup_WC hold_WC setup_BC hold_BC", slacks, " "); \
         for (i in slacks) if (!(slacks[i] in value) || value[slacks[i]] + 0 < 0) ok = 0; \
         printf format, unit, value["cells"], value["macros"], value["unrouted"], value["drc"], \
           value["setup_WC"], value["hold_WC"], value["setup_BC"], value["hold_BC"], \
           (value["port_delay_lines"] == "0" ? "timed" : "open"), wall, (ok ? "met" : "failed"), equiv; \
         exit !(ok && equiv ~ /^proved/) }' $$summary; \
  elif [ -f $(PNR_DIR)/$(1)/flow.log ]; then \
    stage=$$(ls -t $(call PNR_RESULTS,$(1))/*.odb 2>/dev/null | head -1); \
    drc=$$(grep -c '^violation type' $(call PNR_REPORTS,$(1))/5_route_drc.rpt 2>/dev/null); \
    printf "%-12s layout stopped after %s, %s DRC violations, %s, %s min, see %s\n" $(1) \
      "$$(basename $${stage:-none} .odb)" "$${drc:-unknown}" "$${equiv:-equivalence not run}" \
      "$${wall:--}" $(PNR_DIR)/$(1)/flow.log; false; \
  else \
    printf "%-12s not laid out\n" $(1); false; \
  fi

# $(call PNR_EQUIV,unit,top,out dir,netlist,files,modules compared at their pins)
PNR_EQUIV = $(call EQUIV_RUN,$(2),$(3),$(4),$(or $(PNR_CLOCKS_$(1)),$(PNR_CLOCKS)),$(SYN_LIBS),\
  rtl/ftr_if.f,$(SYN_PACKAGES) $(5),$(SYN_LIBDIRS),$(abspath $(SYN_DIR)/units/$(1)/stages),$(6))

PNR_ROUTED_NETLIST = $(abspath $(call PNR_RESULTS,$(1)))/6_final.v
PNR_SYNTH_NETLIST  = $(abspath $(SYN_DIR)/units/$(1)/netlist.v)

pnr-equiv-%:
	@test -f $(call PNR_RESULTS,$*)/6_final.v \
	  || { echo "pnr $*: no routed netlist in $(call PNR_RESULTS,$*)"; exit 1; }
	@echo "equivalence $*"
	@$(if $(SYN_PARTS_$*),$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) pnr-equiv-parts-$*,\
	  $(call PNR_EQUIV,$*,$*,$(PNR_DIR)/$*/equiv,$(call PNR_ROUTED_NETLIST,$*),rtl/$*.sv) \
	  || { cat $(PNR_DIR)/$*/equiv/result.txt; exit 1; })

# Layout adds ports to the parts that it keeps (buffered copies of clk, rst_n and nets between
# parts), so a routed part cannot be proved alone. A unit laid out in parts is therefore proved in
# two steps. Each part of the synthesized netlist, where nothing crosses the part's ports, is proved
# against its own RTL module, and the top against its RTL with the parts as black boxes. The whole
# routed netlist is then proved against the synthesized netlist. The unit is proved only when every
# proof passes. The first line of equiv/result.txt sums up, and one line follows for each proof.
pnr-equiv-parts-%:
	@rm -rf $(PNR_DIR)/$*/equiv
	@mkdir -p $(PNR_DIR)/$*/equiv
	@status=0; failed=""; \
	for part in $(SYN_PARTS_$*) $*; do \
	  if [ $$part = $* ]; then boxes="$(SYN_PARTS_$*)"; else boxes=""; fi; \
	  $(call PNR_EQUIV,$*,$$part,$(PNR_DIR)/$*/equiv/$$part,$(call PNR_SYNTH_NETLIST,$*),$(strip \
	    rtl/$$part.sv),$$boxes) || { status=1; failed="$$failed $$part"; }; \
	  printf "%-18s synthesized against RTL: %s\n" $$part \
	    "$$(head -1 $(PNR_DIR)/$*/equiv/$$part/result.txt)" >> $(PNR_DIR)/$*/equiv/parts.txt; \
	done; \
	$(call EQUIV_NETLIST_RUN,$*,$(PNR_DIR)/$*/equiv/routed,$(call PNR_ROUTED_NETLIST,$*),$(strip \
	  $(call PNR_SYNTH_NETLIST,$*)),$(or $(PNR_CLOCKS_$*),$(PNR_CLOCKS)),$(SYN_LIBS)) \
	  || { status=1; failed="$$failed routed"; }; \
	printf "%-18s routed against synthesized: %s\n" $* \
	  "$$(head -1 $(PNR_DIR)/$*/equiv/routed/result.txt)" >> $(PNR_DIR)/$*/equiv/parts.txt; \
	count=$(words $(SYN_PARTS_$*) $* routed); \
	if [ $$status -eq 0 ]; then \
	  echo "proved ($$count proofs), exit 0" > $(PNR_DIR)/$*/equiv/result.txt; \
	else \
	  echo "failed ($$(echo $$failed | tr ' ' ','), of $$count proofs), exit 1" \
	    > $(PNR_DIR)/$*/equiv/result.txt; \
	fi; \
	cat $(PNR_DIR)/$*/equiv/parts.txt >> $(PNR_DIR)/$*/equiv/result.txt; \
	cat $(PNR_DIR)/$*/equiv/result.txt; exit $$status

pnr-row-%:
	@$(call PNR_ROW,$*)

# =============================================================================
# All units
# =============================================================================

# Units are laid out PNR_JOBS at a time, each on PNR_CORES cores, and a unit that fails does not
# stop the others. A layout that stops at its final report still leaves a routed netlist, so the
# proof runs after a failure too. The netlist simulation runs last.
pnr: pnr-platform
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@status=0; \
	$(MAKE) -s -k -j$(PNR_JOBS) -Otarget -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) pnr-table || status=1; \
	$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) pnr-gate || status=1; \
	exit $$status

# layout and proof of one unit, with the wall time of each in seconds in wall.txt
# The layout flow's stages must run in order and stop at the first error, so they get -j1 -S
# whatever make pnr was started with.
pnr-unit-%:
	@status=0; start=$$(date +%s); \
	$(MAKE) -s -j1 -S -f $(firstword $(MAKEFILE_LIST)) pnr-layout-$* || status=1; \
	middle=$$(date +%s); \
	$(MAKE) -s -j1 -S -f $(firstword $(MAKEFILE_LIST)) pnr-equiv-$* || status=1; \
	end=$$(date +%s); \
	mkdir -p $(PNR_DIR)/$*; \
	printf "layout %d\nequivalence %d\n" $$((middle - start)) $$((end - middle)) \
	  > $(PNR_DIR)/$*/wall.txt; \
	exit $$status

# table of the units laid out so far
pnr-table:
	@mkdir -p $(PNR_DIR)
	@{ echo "# rtl $(SYN_RTL_STATE)"; echo "# constraints $(SYN_UNIT_SDC), corners WC BC"; \
	  $(PNR_HEADER); } > $(PNR_DIR)/units.txt; \
	status=0; for unit in $(PNR_UNITS); do \
	  { $(call PNR_ROW,$$unit); } >> $(PNR_DIR)/units.txt || status=1; \
	done; \
	cat $(PNR_DIR)/units.txt; exit $$status

# =============================================================================
# Netlist simulation
# =============================================================================

# The reduced build is synthesized whole and runs two top-level tests from X, with every output
# checked for unknowns out of reset (dv/gate/ftr_gate_xcheck.sv): the register smoke test and one
# burst on one channel from grant to report.
PNR_GATE_DIR      = $(PNR_DIR)/gate
PNR_GATE_CHANNELS = 4
PNR_GATE_LINKS    = 1
PNR_GATE_PARAMS   = CHANNELS=$(PNR_GATE_CHANNELS) LINKS=$(PNR_GATE_LINKS)
PNR_GATE_TESTS    = gate_smoke gate_k1

PNR_GATE_SEED_gate_smoke = 3
PNR_GATE_ARGS_gate_smoke = +check_regs
PNR_GATE_SEED_gate_k1    = 11
PNR_GATE_ARGS_gate_k1    = +case=$(abspath dv/tests/cases/one_k1_jump) +timeout_cycles=300000

# The netlist has no parameters, so the testbench's are declared on a copy of it.
PNR_GATE_HEADER  = parameter int CHANNELS = $(PNR_GATE_CHANNELS), parameter int LINKS = $(PNR_GATE_LINKS)
PNR_GATE_NETLIST = $(PNR_GATE_DIR)/ftr_top_gate.v

# The testbench files are those of dv/tb/ftr_tb.f, without the RTL and its bound checkers.
PNR_GATE_FLIST = $(PNR_GATE_DIR)/gate.f

PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr-gate

pnr-gate: pnr-platform
	@rm -rf $(PNR_GATE_DIR)
	@mkdir -p $(PNR_GATE_DIR)
	@$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) synth SYN_PARAMS="$(PNR_GATE_PARAMS)" \
	  SYN_DIR=$(PNR_GATE_DIR)/syn
	@sed '0,/^module ftr_top(/s//module ftr_top #($(PNR_GATE_HEADER)) (/' \
	  $(PNR_GATE_DIR)/syn/full/netlist.v > $(PNR_GATE_NETLIST)
	@{ echo $(abspath rtl/ftr_pkg.sv); \
	   sed -n 's|^\(ftr_tb_[a-z_]*\.sv\)$$|$(abspath dv/tb)/\1|p' dv/tb/ftr_tb.f; \
	   echo $(abspath dv/gate/ftr_gate_xcheck.sv); } > $(PNR_GATE_FLIST)
	@status=0; for test in $(PNR_GATE_TESTS); do \
	  $(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) pnr-gate-sim-$$test || status=1; \
	done; exit $$status

pnr-gate-sim-%:
	@echo "gate-level $* $(PNR_GATE_PARAMS)"
	@mkdir -p $(PNR_GATE_DIR)/$*
	@$(MAKE) -s -f $(firstword $(MAKEFILE_LIST)) sim-one TOP=ftr_tb_top FLIST=$(PNR_GATE_FLIST) \
	  SEED=$(PNR_GATE_SEED_$*) BUILD=$(PNR_GATE_DIR)/$* \
	  ARGS="$(abspath $(PNR_GATE_NETLIST)) $(PNR_CELL_MODELS) $(SIM_NO_TIMING) \
	    $(addprefix -G,$(PNR_GATE_PARAMS)) $(PNR_GATE_ARGS_$*) +test=$*" \
	  > $(PNR_GATE_DIR)/$*/sim.log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL) $*|^xcheck:' $(PNR_GATE_DIR)/$*/sim.log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS $*' $(PNR_GATE_DIR)/$*/sim.log \
	   || grep -q -E 'FAIL|unknown at' $(PNR_GATE_DIR)/$*/sim.log; then \
	  echo "gate-level $*: failed, see $(PNR_GATE_DIR)/$*/sim.log"; exit 1; \
	fi
