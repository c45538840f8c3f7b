# ============================================================================
# gls.mk
# Gate-level tests and the macro build's RTL test of Aksu-ECMP
# ============================================================================

ECMP_GLS_OUT    := $(ECMP_OUT)/gls
ECMP_GLS_MODELS := $(AKS_ROOT)/dv/ecmp/gls/macros.f

# Tests and seeds of each run
ECMP_GATE_TEST  := smoke
ECMP_GATE_RESET := reset_traffic
ECMP_MACRO_LIST := smoke region_switch

ecmp_gls_seed_gate_test  := 41
ecmp_gls_seed_gate_reset := 42
ecmp_gls_seed_macro      := 43

# The testbench keeps its own copy of the register map and formats, so the
# netlist needs no package beside it
ecmp_gls_netlist = $(abspath $(call syn_netlist,$(1))) $(GLS_CELLS) -f $(ECMP_GLS_MODELS) \
  +define+AKS_TB_GATE $(SIM_GATE)

ecmp_gls_macro_rtl = -f $(AKS_ROOT)/$(build_files_$(1)) -f $(ECMP_GLS_MODELS) \
  +define+AKS_ASAP7_MACROS $(SIM_GATE)

# Testbench and test, sized as the build: $(call ecmp_gls_test,BUILD,TEST,SEED)
ecmp_gls_test = -f $(ECMP_TB) $(call ecmp_define,$(1)) $(SIM_TOP) aks_ecmp_tb $(SIM_SEED) $(3) \
  +TEST=$(2)

# Whole command line: $(call ecmp_gls_gate,BUILD,TEST,SEED) and
# $(call ecmp_gls_macro,BUILD-TEST)
ecmp_gls_gate  = $(call ecmp_gls_netlist,$(1)) $(call ecmp_gls_test,$(1),$(2),$(3))
ecmp_gls_macro = $(call ecmp_gls_macro_rtl,$(word 1,$(subst -, ,$(1)))) \
  $(call ecmp_gls_test,$(word 1,$(subst -, ,$(1))),$(word 2,$(subst -, ,$(1))),$(ecmp_gls_seed_macro))

ECMP_GATE_TESTS  := $(addprefix gate-test-,$(ECMP_BUILDS))
ECMP_GATE_RESETS := $(addprefix gate-reset-,$(ECMP_BUILDS))
ECMP_MACRO_TESTS := $(addprefix macro-test-,$(ECMP_BUILDS))
ECMP_MACRO_RUNS  := $(foreach build,$(ECMP_BUILDS),$(addprefix macro-test-$(build)-,$(ECMP_MACRO_LIST)))

.PHONY: $(ECMP_GATE_TESTS) $(ECMP_GATE_RESETS) $(ECMP_MACRO_TESTS) $(ECMP_MACRO_RUNS)

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
gate-test: $(ECMP_GATE_TESTS)
gate-reset: $(ECMP_GATE_RESETS)

$(ECMP_GATE_TESTS): gate-test-%: synth-%
	$(call gls_run,gate-test-$*,$(ECMP_GLS_OUT),$(call ecmp_gls_gate,$*,$(ECMP_GATE_TEST),$(ecmp_gls_seed_gate_test)))

# Started from X, with every valid, ready and irq_o known after each reset
$(ECMP_GATE_RESETS): gate-reset-%: synth-%
	$(call gls_run,gate-reset-$*,$(ECMP_GLS_OUT),$(call ecmp_gls_gate,$*,$(ECMP_GATE_RESET),$(ecmp_gls_seed_gate_reset)))

# ----------------------------------------------------------------------------
# RTL of the macro build with the macro models
# ----------------------------------------------------------------------------
macro-test: $(ECMP_MACRO_TESTS)

$(ECMP_MACRO_TESTS): macro-test-%: $(addprefix macro-test-%-,$(ECMP_MACRO_LIST))

$(ECMP_MACRO_RUNS): macro-test-%:
	$(call gls_run,macro-test-$*,$(ECMP_GLS_OUT),$(call ecmp_gls_macro,$*))
