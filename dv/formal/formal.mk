# ============================================================================
# formal.mk
# Proofs of the primitives and their assertion runs
# ============================================================================

FV_DIR   := $(AKS_ROOT)/dv/formal
FV_OUT   := $(BUILD)/formal
FV_SBY   := $(FV_DIR)/aks_formal.sby
FV_FILES := $(FV_DIR)/files.f
FV_TB    := $(FV_DIR)/aks_fv_tb.sv

# Proofs first, then the reachability covers of each wrapper
FV_TASKS := epoch_order fifo_d4 fifo_d3 reg_slice id_pool rr_arb_n4 rr_arb_n3 rr_arb_take \
            cover_fifo cover_slice cover_pool cover_arb cover_epoch
FV_SEEDS := 1 2 3

FV_SOURCES := $(FV_SBY) $(FV_FILES) $(FV_TB) $(wildcard $(FV_DIR)/aks_fv_*.sv) \
              $(wildcard $(AKS_ROOT)/rtl/*.sv $(AKS_ROOT)/rtl/*.svh)

.PHONY: formal
formal: $(addprefix $(FV_OUT)/task-,$(addsuffix .rc,$(FV_TASKS))) \
        $(addprefix $(FV_OUT)/sva-,$(addsuffix .rc,$(FV_SEEDS)))
	@sh $(FV_DIR)/summary.sh $(FV_OUT) "$(FV_TASKS)" "$(FV_SEEDS)"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes.
$(FV_OUT)/task-%.rc: $(FV_SOURCES)
	@mkdir -p $(FV_OUT)
	@echo "formal $*"
	@sby -f -d $(FV_OUT)/$* $(FV_SBY) $* > $(FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(FV_OUT)/$*/status ]; then cut -d' ' -f1 $(FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(FV_OUT)/sva-%.rc: $(FV_SOURCES)
	@mkdir -p $(FV_OUT)/sva-$*
	@echo "formal assertions, seed $*"
	@cd $(FV_OUT)/sva-$* && $(SIM_RUN) -f $(FV_FILES) $(FV_TB) $(SIM_TOP) aks_fv_tb $(SIM_SEED) $* \
	  > $(abspath $(FV_OUT))/sva-$*.log 2>&1; echo $$? > $(abspath $@)
