# =============================================================================
# pnr.mk
# Router and equivalence commands for make pnr
# =============================================================================

# router under the stock flow
ROUTER_EXE ?= /usr/local/bin/laypnr

# $(call ROUTER_FLOW,work dir,config,variables,target)
ROUTER_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(2) WORK_HOME=$(1) OPENROAD_EXE=$(ROUTER_EXE) $(3) $(4)

# $(call EQUIV_RUN,top,out dir,netlist,clocks,libraries,file lists,files,library folders,stages,
#   modules compared at their pins)
EQUIV_RUN = sh tools/equiv.sh "$(1)" "$(2)" "$(3)" "$(4)" "$(5)" "$(6)" "$(7)" "$(8)" "$(9)" "$(10)"

# $(call EQUIV_NETLIST_RUN,top,out dir,netlist,synthesized netlist,clocks,libraries)
EQUIV_NETLIST_RUN = sh tools/equiv_netlist.sh "$(1)" "$(2)" "$(3)" "$(4)" "$(5)" "$(6)"

# simulator option for netlists: cell timing checks and paths off
SIM_NO_TIMING = -nospecify
