# ============================================================================
# gls.mk
# Gate-level tests and the macro build's RTL test of Aksu-LPM
# ============================================================================

LPM_GLS_OUT    := $(LPM_OUT)/gls
LPM_GLS_MODELS := $(AKS_ROOT)/dv/lpm/gls/macros.f
GLS_TIMEOUT    ?= 3600

# Cell models of the platform, read where they lie
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(addprefix $(GLS_CELL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Seeds of each build
lpm_gls_seed_single := 2
lpm_gls_seed_vrf    := 22

# The testbench imports the package, which the netlist does not hold
lpm_gls_netlist = $(AKS_ROOT)/rtl/lpm/aks_lpm_pkg.sv $(abspath $(call syn_netlist,$(1))) $(GLS_CELLS) \
  -f $(LPM_GLS_MODELS) +define+AKS_TB_GATE $(SIM_GATE)

lpm_gls_macro_rtl = -f $(AKS_ROOT)/$(build_files_$(1)) -f $(LPM_GLS_MODELS) +define+AKS_ASAP7_MACROS

.PHONY: gate-test gate-reset macro-test

# ----------------------------------------------------------------------------
# One run: $(call lpm_gls_run,NAME,BUILD,TEST,SOURCES)
# ----------------------------------------------------------------------------
# A run passes only on exit status 0 with TEST PASSED in its log
define lpm_gls_run
	@mkdir -p $(LPM_GLS_OUT)/$(1)
	@echo "test $(1)"
	@start=$$(date +%s); \
	cd $(LPM_GLS_OUT)/$(1) && timeout $(GLS_TIMEOUT) $(SIM_RUN) $(4) -f $(LPM_TB) $(call lpm_define,$(2)) \
	  $(SIM_TOP) aks_tb $(SIM_SEED) $(lpm_gls_seed_$(2)) +TEST=$(3) +CASES=$(DV_CASES) \
	  > $(abspath $(LPM_GLS_OUT))/$(1).log 2>&1; \
	rc=$$?; echo $$rc > $(abspath $(LPM_GLS_OUT))/$(1).rc; \
	echo "$(1): status $$rc after $$(( $$(date +%s) - start )) s"; \
	test $$rc = 0 && grep -q "TEST PASSED" $(abspath $(LPM_GLS_OUT))/$(1).log || \
	  { tail -n 20 $(abspath $(LPM_GLS_OUT))/$(1).log; echo "$(1) failed"; exit 1; }
endef

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
gate-test: $(addprefix gate-test-,$(LPM_BUILDS))
gate-reset: $(addprefix gate-reset-,$(LPM_BUILDS))

gate-test-%: synth-%
	$(call lpm_gls_run,gate-test-$*,$*,static_group,$(call lpm_gls_netlist,$*))

# Started from X, with every valid, ready and irq_o known after reset
gate-reset-%: synth-%
	$(call lpm_gls_run,gate-reset-$*,$*,reset_known,$(call lpm_gls_netlist,$*))

# ----------------------------------------------------------------------------
# RTL of the macro build with the macro models
# ----------------------------------------------------------------------------
macro-test: $(addprefix macro-test-,$(LPM_BUILDS))

macro-test-%:
	$(call lpm_gls_run,macro-test-$*,$*,static_group,$(call lpm_gls_macro_rtl,$*))
