# ============================================================================
# gls.mk
# Gate-level and macro-build runs shared by the blocks
# ============================================================================

GLS_TIMEOUT ?= 3600

# Cell models of the platform, read where they lie
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(addprefix $(GLS_CELL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Model of the clock-gate cell that the macro build instantiates
GLS_CLOCK_GATE := $(GLS_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v

# Each block adds its own runs to these targets
.PHONY: gate-test gate-reset macro-test

# ----------------------------------------------------------------------------
# One run: $(call gls_run,NAME,FOLDER,ARGUMENTS)
# ----------------------------------------------------------------------------
# A run passes only on exit status 0 with TEST PASSED in its log
define gls_run
	@mkdir -p $(2)/$(1)
	@echo "test $(1)"
	@start=$$(date +%s); \
	cd $(2)/$(1) && timeout $(GLS_TIMEOUT) $(SIM_RUN) $(3) \
	  > $(abspath $(2))/$(1).log 2>&1; \
	rc=$$?; echo $$rc > $(abspath $(2))/$(1).rc; \
	echo "$(1): status $$rc after $$(( $$(date +%s) - start )) s"; \
	test $$rc = 0 && grep -q "TEST PASSED" $(abspath $(2))/$(1).log || \
	  { tail -n 20 $(abspath $(2))/$(1).log; echo "$(1) failed"; exit 1; }
endef
