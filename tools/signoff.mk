# ============================================================================
# signoff.mk
# Equivalence with eqcheck and gate-level options of Poppy
# ============================================================================

EQ_WALL_S  ?= 1800
EQ_THREADS ?= 2

# Gate netlists run without timing, in four states from X
SIM_GATE = -nospecify --timescale 1ns/1ps

# Run folder of one check, and the routed netlist of each top, as the flow of
# layout.mk writes it
eq_dir            = $(BUILD)/$(build_block_$(1))/equiv
eq_routed_netlist = $(call pnr_dir,$(1))/results/asap7/$(build_top_$(1))/base/6_final.v

# Cells that layout adds without any logic
EQ_LAYOUT_CELLS := \
  TAPCELL_ASAP7_75t_R FILLER_ASAP7_75t_R FILLERxp5_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R \
  DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

.PHONY: equiv-synth equiv-routed

# ----------------------------------------------------------------------------
# Reference, job and check of one netlist: $(call eq_command,BUILD)
# ----------------------------------------------------------------------------
# Every macro that the wrappers can choose is a box of the reference, and is
# compared at its pins
eq_command = python3 tools/equiv.py --top $(build_top_$(1)) --file-list $(build_files_$(1)) \
  $(addprefix --define ,$(SYN_DEFINES)) --stages $(call syn_dir,$(1))/stages \
  $(addprefix --cell-lib ,$(SYN_CELL_LIBS)) \
  $(foreach macro,$(SYN_MACROS),--macro $(macro)=$(SYN_LIB_DIR)/$(macro).lib) \
  --clock clk_i --wall $(EQ_WALL_S) --threads $(EQ_THREADS)

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
equiv-synth: $(addprefix equiv-synth-,$(SIGNOFF_BUILDS))

equiv-synth-%: synth-%
	$(call eq_command,$*) --netlist $(call syn_netlist,$*) $(call eq_dir,$*)/synth-$*

# ----------------------------------------------------------------------------
# Routed netlists
# ----------------------------------------------------------------------------
equiv-routed: $(addprefix equiv-routed-,$(SIGNOFF_BUILDS))

equiv-routed-%: layout-%
	$(call eq_command,$*) $(addprefix --ignore-cell ,$(EQ_LAYOUT_CELLS)) \
	  --netlist $(call eq_routed_netlist,$*) $(call eq_dir,$*)/routed-$*
