# ============================================================================
# layout.mk
# Layout of both tops with laypnr under OpenROAD-flow-scripts
# ============================================================================

PNR_BUILD   := $(BUILD)/pnr
PNR_CONFIG  := $(AKS_ROOT)/syn/layout.mk
PNR_CHECK   := syn/layout_check.py
PNR_CORES   ?= 4
PNR_EXE     := $(shell command -v laypnr)

# Flow targets from the gate netlist to the merged GDS
PNR_STAGES  := synth floorplan place cts route finish

.PHONY: layout layout-tools

layout-tools:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "missing tool: laypnr"; exit 1; }

# ----------------------------------------------------------------------------
# One top per folder, started clean so that no earlier report is read
# ----------------------------------------------------------------------------
# The run folder is build/pnr/aks_lpm_<build>, with the flow's logs/, reports/
# and results/ below it, and the flow's messages in flow.log. The flow's own
# make runs with -j1 because its steps must run in order.
layout-%: synth-% layout-tools
	rm -rf $(PNR_BUILD)/aks_lpm_$*
	@mkdir -p $(PNR_BUILD)/aks_lpm_$*
	cd $(PNR_BUILD)/aks_lpm_$* && $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) \
	  LAYOUT_TOP=aks_lpm_$* \
	  SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD))/$*/aks_lpm_$*.v \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  WORK_HOME=. \
	  $(PNR_STAGES) > flow.log 2>&1 \
	  || { tail -n 40 flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Both tops, then the check of their reports
# ----------------------------------------------------------------------------
layout: $(addprefix layout-,$(BUILDS))
	python3 $(PNR_CHECK) $(addprefix $(PNR_BUILD)/aks_lpm_,$(BUILDS))
