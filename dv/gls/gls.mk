# ============================================================================
# gls.mk
# Gate-level tests and the RTL test of the macro build
# ============================================================================

GLS_OUT     := $(BUILD)/gls
GLS_MODELS  := $(AKS_ROOT)/dv/gls/macros.f
GLS_TIMEOUT ?= 3600

# Cell models of the platform, read where they lie
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(addprefix $(GLS_CELL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Seeds of each build
gls_seed_single := 2
gls_seed_vrf    := 22

# The testbench imports the package, which the netlist does not hold
gls_netlist = $(AKS_ROOT)/rtl/aks_lpm_pkg.sv $(abspath $(SYN_BUILD))/$(1)/aks_lpm_$(1).v $(GLS_CELLS) \
  -f $(GLS_MODELS) +define+AKS_TB_GATE $(SIM_GATE)

gls_macro_rtl = -f $(AKS_ROOT)/rtl/aks_lpm_$(1).f -f $(GLS_MODELS) +define+AKS_ASAP7_MACROS

.PHONY: gate-test gate-reset macro-test

# ----------------------------------------------------------------------------
# One run: $(call gls_run,NAME,BUILD,TEST,SOURCES)
# ----------------------------------------------------------------------------
# A run passes only on exit status 0 with TEST PASSED in its log
define gls_run
	@mkdir -p $(GLS_OUT)/$(1)
	@echo "test $(1)"
	@start=$$(date +%s); \
	cd $(GLS_OUT)/$(1) && timeout $(GLS_TIMEOUT) $(SIM_RUN) $(4) -f $(DV_TB) $(call dv_define,$(2)) \
	  $(SIM_TOP) aks_tb $(SIM_SEED) $(gls_seed_$(2)) +TEST=$(3) +CASES=$(DV_CASES) \
	  > $(abspath $(GLS_OUT))/$(1).log 2>&1; \
	rc=$$?; echo $$rc > $(abspath $(GLS_OUT))/$(1).rc; \
	echo "$(1): status $$rc after $$(( $$(date +%s) - start )) s"; \
	test $$rc = 0 && grep -q "TEST PASSED" $(abspath $(GLS_OUT))/$(1).log || \
	  { tail -n 20 $(abspath $(GLS_OUT))/$(1).log; echo "$(1) failed"; exit 1; }
endef

# ----------------------------------------------------------------------------
# Synthesized netlists
# ----------------------------------------------------------------------------
gate-test: $(addprefix gate-test-,$(BUILDS))
gate-reset: $(addprefix gate-reset-,$(BUILDS))

gate-test-%: synth-%
	$(call gls_run,gate-test-$*,$*,static_group,$(call gls_netlist,$*))

# Started from X, with every valid, ready and irq_o known after reset
gate-reset-%: synth-%
	$(call gls_run,gate-reset-$*,$*,reset_known,$(call gls_netlist,$*))

# ----------------------------------------------------------------------------
# RTL of the macro build with the macro models
# ----------------------------------------------------------------------------
macro-test: $(addprefix macro-test-,$(BUILDS))

macro-test-%:
	$(call gls_run,macro-test-$*,$*,static_group,$(call gls_macro_rtl,$*))
