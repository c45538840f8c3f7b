# ============================================================================
# synth.mk
# Synthesis and elaboration check with gatesyn
# ============================================================================

SYN_BUILD    := $(BUILD)/syn
SYN_THREADS  ?= 2
SYN_DEFINES  := AKS_ASAP7_MACROS

# ----------------------------------------------------------------------------
# ASAP7 platform: slow corner, RVT cells, RAM macros
# ----------------------------------------------------------------------------
SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR  := $(SYN_PLATFORM)/lib/NLDM
SYN_LEF_DIR  := $(SYN_PLATFORM)/lef

SYN_CELL_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Every macro that the RAM wrappers can choose
SYN_MACROS := \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 \
  fakeram7_256x32 fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 \
  fakeram7_64x21

SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LEFS := \
  $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(SYN_LEF_DIR)/,$(addsuffix .lef,$(SYN_MACROS)))

SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Library cells that the RTL instantiates by name: the clock-gate wrapper's
# cell, from the sequential library
SYN_CELLS    := ICGx1_ASAP7_75t_R
SYN_CELL_LIB := $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Results of one build: $(call syn_dir,BUILD) and its netlist
syn_dir     = $(BUILD)/$(build_block_$(1))/syn/$(1)
syn_netlist = $(call syn_dir,$(1))/$(build_top_$(1)).v

.PHONY: synth elab syn-platform

syn-platform:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for f in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) $(SYN_LEFS); do \
	  test -f $$f || { echo "missing platform file $$f"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Macro stubs for the elaboration check, written from the macros' Liberty
# ----------------------------------------------------------------------------
$(SYN_BUILD)/macro_stubs.v: | syn-platform
	@mkdir -p $(SYN_BUILD)
	yosys -q -p "read_liberty -lib $(SYN_MACRO_LIBS) $(SYN_CELL_LIB); \
	  select $(addprefix =,$(SYN_MACROS) $(SYN_CELLS)); write_verilog -noattr -blackboxes -selected $@.tmp"
	mv $@.tmp $@

# ----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
# The stubs are named as black boxes one by one, because a lint option that
# boxes every port-only module would also pass a unit whose body is missing
$(addprefix elab-,$(BUILDS)): elab-%: $(SYN_BUILD)/macro_stubs.v
	gatesyn lint --top $(build_top_$*) --rules chip --no-latches \
	  --ours $(SYN_BUILD)/macro_stubs.v $(addprefix --blackbox ,$(SYN_MACROS) $(SYN_CELLS)) \
	  $(addprefix -D ,$(SYN_DEFINES)) -f $(build_files_$*)

# ----------------------------------------------------------------------------
# Synthesis of each build at full size
# ----------------------------------------------------------------------------
synth: $(addprefix synth-,$(BUILDS))
	python3 tools/syn_report.py $(foreach build,$(BUILDS),$(call syn_dir,$(build)))

synth-%: syn-platform
	@mkdir -p $(call syn_dir,$*)
	gatesyn --run-record $(call syn_dir,$*)/run.json tools/synth.tcl \
	  $(build_top_$*) $(build_files_$*) $(build_sdc_$*) $(call syn_dir,$*) $(SYN_THREADS) \
	  "$(SYN_DEFINES)" "$(SYN_CELL_LIBS)" "$(SYN_MACRO_LIBS)" "$(SYN_LEFS)" \
	  "$(SYN_DONT_USE)" 2> $(call syn_dir,$*)/synth.log \
	  || { tail -n 30 $(call syn_dir,$*)/synth.log; exit 1; }
