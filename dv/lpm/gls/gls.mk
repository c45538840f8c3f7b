# ============================================================================
# gls.mk
# Gate-level tests and the macro build's RTL test of Aksu-LPM
# ============================================================================

LPM_GLS_OUT    := $(LPM_OUT)/gls
LPM_GLS_MODELS := $(AKS_ROOT)/dv/lpm/gls/macros.f

# Seeds of each build
lpm_gls_seed_single := 2
lpm_gls_seed_vrf    := 22

# The testbench imports the package, which the netlist does not hold
lpm_gls_netlist = $(AKS_ROOT)/rtl/lpm/aks_lpm_pkg.sv $(abspath $(call syn_netlist,$(1))) $(GLS_CELLS) \
  -f $(LPM_GLS_MODELS) +define+AKS_TB_GATE $(SIM_GATE)

lpm_gls_macro_rtl = -f $(AKS_ROOT)/$(build_files_$(1)) -f $(LPM_GLS_MODELS) +define+AKS_ASAP7_MACROS

# Testbench and test: $(call lpm_gls_test,BUILD,TEST)
lpm_gls_test = -f $(LPM_TB) $(call lpm_define,$(1)) $(SIM_TOP) aks_tb $(SIM_SEED) $(lpm_gls_seed_$(1)) \
  +TEST=$(2) +CASES=$(DV_CASES)

LPM_GATE_TESTS  := $(addprefix gate-test-,$(LPM_BUILDS))
LPM_GATE_RESETS := $(addprefix gate-reset-,$(LPM_BUILDS))
LPM_MACRO_TESTS := $(addprefix macro-test-,$(LPM_BUILDS))

.PHONY: $(LPM_GATE_TESTS) $(LPM_GATE_RESETS) $(LPM_MACRO_TESTS)

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
gate-test: $(LPM_GATE_TESTS)
gate-reset: $(LPM_GATE_RESETS)

$(LPM_GATE_TESTS): gate-test-%: synth-%
	$(call gls_run,gate-test-$*,$(LPM_GLS_OUT),$(call lpm_gls_netlist,$*) $(call lpm_gls_test,$*,static_group))

# Started from X, with every valid, ready and irq_o known after reset
$(LPM_GATE_RESETS): gate-reset-%: synth-%
	$(call gls_run,gate-reset-$*,$(LPM_GLS_OUT),$(call lpm_gls_netlist,$*) $(call lpm_gls_test,$*,reset_known))

# ----------------------------------------------------------------------------
# RTL of the macro build with the macro models
# ----------------------------------------------------------------------------
macro-test: $(LPM_MACRO_TESTS)

$(LPM_MACRO_TESTS): macro-test-%:
	$(call gls_run,macro-test-$*,$(LPM_GLS_OUT),$(call lpm_gls_macro_rtl,$*) $(call lpm_gls_test,$*,static_group))
