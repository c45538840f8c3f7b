# ============================================================================
# gls.mk
# Gate-level tests and the macro build's RTL test of Aksu-ACL
# ============================================================================

ACL_GLS_OUT    := $(ACL_OUT)/gls
ACL_GLS_MODELS := $(AKS_ROOT)/dv/acl/gls/macros.f

# Tests and seeds of each run
ACL_GATE_TEST  := all_match
ACL_MACRO_LIST := all_match random_rules

acl_gls_seed_gate_test  := 41
acl_gls_seed_gate_reset := 42
acl_gls_seed_macro      := 43

# The testbench imports the package, which the netlist does not hold
acl_gls_netlist = $(AKS_ROOT)/rtl/acl/aks_acl_pkg.sv $(abspath $(call syn_netlist,$(1))) $(GLS_CELLS) \
  -f $(ACL_GLS_MODELS) +define+AKS_TB_GATE $(SIM_GATE)

# The clock-gate cell model sets its own time scale and carries timing
# checks, so the macro build runs with the gate-level options as well
acl_gls_macro_rtl = -f $(AKS_ROOT)/$(build_files_$(1)) -f $(ACL_GLS_MODELS) $(GLS_CLOCK_GATE) \
  +define+AKS_ASAP7_MACROS $(SIM_GATE)

# Testbench and test: $(call acl_gls_test,BUILD,TEST,SEED)
acl_gls_test = -f $(ACL_TB) $(call acl_define,$(1)) $(SIM_TOP) aks_acl_tb $(SIM_SEED) $(3) +TEST=$(2)

# Whole command line: $(call acl_gls_gate,BUILD,TEST,SEED) and
# $(call acl_gls_macro,BUILD-TEST)
acl_gls_gate  = $(call acl_gls_netlist,$(1)) $(call acl_gls_test,$(1),$(2),$(3))
acl_gls_macro = $(call acl_gls_macro_rtl,$(word 1,$(subst -, ,$(1)))) \
  $(call acl_gls_test,$(word 1,$(subst -, ,$(1))),$(word 2,$(subst -, ,$(1))),$(acl_gls_seed_macro))

ACL_GATE_TESTS  := $(addprefix gate-test-,$(ACL_BUILDS))
ACL_GATE_RESETS := $(addprefix gate-reset-,$(ACL_BUILDS))
ACL_MACRO_TESTS := $(addprefix macro-test-,$(ACL_BUILDS))
ACL_MACRO_RUNS  := $(foreach build,$(ACL_BUILDS),$(addprefix macro-test-$(build)-,$(ACL_MACRO_LIST)))

.PHONY: $(ACL_GATE_TESTS) $(ACL_GATE_RESETS) $(ACL_MACRO_TESTS) $(ACL_MACRO_RUNS)

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
gate-test: $(ACL_GATE_TESTS)
gate-reset: $(ACL_GATE_RESETS)

$(ACL_GATE_TESTS): gate-test-%: synth-%
	$(call gls_run,gate-test-$*,$(ACL_GLS_OUT),$(call acl_gls_gate,$*,$(ACL_GATE_TEST),$(acl_gls_seed_gate_test)))

# Started from X, with every valid, ready and irq_o known after reset
$(ACL_GATE_RESETS): gate-reset-%: synth-%
	$(call gls_run,gate-reset-$*,$(ACL_GLS_OUT),$(call acl_gls_gate,$*,reset_known,$(acl_gls_seed_gate_reset)))

# ----------------------------------------------------------------------------
# RTL of the macro build with the macro and clock-gate models
# ----------------------------------------------------------------------------
macro-test: $(ACL_MACRO_TESTS)

$(ACL_MACRO_TESTS): macro-test-%: $(addprefix macro-test-%-,$(ACL_MACRO_LIST))

$(ACL_MACRO_RUNS): macro-test-%:
	$(call gls_run,macro-test-$*,$(ACL_GLS_OUT),$(call acl_gls_macro,$*))
