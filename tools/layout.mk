# ============================================================================
# layout.mk
# Layout of every build with laypnr under OpenROAD-flow-scripts
# ============================================================================

PNR_CONFIG  := $(AKS_ROOT)/syn/layout.mk
PNR_CHECK   := syn/layout_check.py
PNR_CORES   ?= 4
PNR_EXE     := $(shell command -v laypnr)

# Flow targets from the gate netlist to the merged GDS
PNR_STAGES  := synth floorplan place cts route finish

.PHONY: layout layout-tools

# Run folder of one build: $(call pnr_dir,BUILD)
pnr_dir = $(BUILD)/$(build_block_$(1))/pnr/$(build_top_$(1))

layout-tools:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "missing tool: laypnr"; exit 1; }

# ----------------------------------------------------------------------------
# One top per folder, started clean so that no earlier report is read
# ----------------------------------------------------------------------------
# The run folder is build/<block>/pnr/<top>, with the flow's logs/, reports/
# and results/ below it, and the flow's messages in flow.log. The flow's own
# make runs with -j1 because its steps must run in order.
layout-%: synth-% layout-tools
	rm -rf $(call pnr_dir,$*)
	@mkdir -p $(call pnr_dir,$*)
	cd $(call pnr_dir,$*) && $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) \
	  LAYOUT_TOP=$(build_top_$*) \
	  LAYOUT_SDC=$(abspath $(build_sdc_$*)) \
	  SYNTH_NETLIST_FILES=$(abspath $(call syn_netlist,$*)) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  WORK_HOME=. \
	  $(PNR_STAGES) > flow.log 2>&1 \
	  || { tail -n 40 flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Every top, then the check of their reports
# ----------------------------------------------------------------------------
layout: $(addprefix layout-,$(SIGNOFF_BUILDS))
	python3 $(PNR_CHECK) $(foreach build,$(SIGNOFF_BUILDS),$(call pnr_dir,$(build)))
