# ============================================================================
# formal.mk
# Proofs of the primitives and their assertion runs
# ============================================================================

FV_DIR        := $(AKS_ROOT)/dv/formal
FV_OUT        := $(BUILD)/formal
FV_SBY        := $(FV_DIR)/aks_formal.sby
FV_LOOKUP_SBY := $(FV_DIR)/aks_formal_lookup.sby
FV_FILES      := $(FV_DIR)/files.f
FV_TB         := $(FV_DIR)/aks_fv_tb.sv
FV_LOOKUP_F   := $(FV_DIR)/files_lookup.f
FV_LOOKUP_TB  := $(FV_DIR)/aks_fv_lookup_tb.sv

# Tasks of aks_formal.sby, proofs first, then the reachability covers of
# each wrapper. FV_LOOKUP_TASKS names the tasks of aks_formal_lookup.sby.
# Task names must differ across the two files, because they share FV_OUT.
FV_TASKS := epoch_order fifo_d4 fifo_d3 reg_slice id_pool rr_arb_n4 rr_arb_n3 rr_arb_take \
            epoch_retire group_own rw_range rw_context \
            cover_fifo cover_slice cover_pool cover_arb cover_epoch \
            cover_retire cover_own cover_range cover_context
FV_LOOKUP_TASKS := cpl_order_s2 cpl_order_s1 read_id_n8 read_id_n4 cover_cpl cover_read_id
FV_ALL_TASKS    := $(FV_TASKS) $(FV_LOOKUP_TASKS)

# Seeds of the assertion runs of aks_fv_tb.sv, and of aks_fv_lookup_tb.sv
FV_SEEDS        := 1 2 3
FV_LOOKUP_SEEDS := 1 2 3
FV_ALL_SEEDS    := $(FV_SEEDS) $(addprefix lookup-,$(FV_LOOKUP_SEEDS))

FV_SOURCES := $(FV_SBY) $(wildcard $(FV_LOOKUP_SBY)) $(FV_FILES) $(FV_TB) \
              $(wildcard $(FV_LOOKUP_F) $(FV_LOOKUP_TB)) \
              $(wildcard $(FV_DIR)/aks_fv_*.sv) $(wildcard $(AKS_ROOT)/rtl/*.sv $(AKS_ROOT)/rtl/*.svh)

.PHONY: formal
formal: $(addprefix $(FV_OUT)/task-,$(addsuffix .rc,$(FV_ALL_TASKS))) \
        $(addprefix $(FV_OUT)/sva-,$(addsuffix .rc,$(FV_ALL_SEEDS)))
	@sh $(FV_DIR)/summary.sh $(FV_OUT) "$(FV_ALL_TASKS)" "$(FV_ALL_SEEDS)"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes.
# A task takes its script from the file that lists it.
FV_TASK_SBY = $(FV_SBY)
$(addprefix $(FV_OUT)/task-,$(addsuffix .rc,$(FV_LOOKUP_TASKS))): FV_TASK_SBY = $(FV_LOOKUP_SBY)

$(FV_OUT)/task-%.rc: $(FV_SOURCES)
	@mkdir -p $(FV_OUT)
	@echo "formal $*"
	@sby -f -d $(FV_OUT)/$* $(FV_TASK_SBY) $* > $(FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(FV_OUT)/$*/status ]; then cut -d' ' -f1 $(FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(FV_OUT)/sva-lookup-%.rc: $(FV_SOURCES)
	@mkdir -p $(FV_OUT)/sva-lookup-$*
	@echo "formal lookup assertions, seed $*"
	@cd $(FV_OUT)/sva-lookup-$* && $(SIM_RUN) -f $(FV_LOOKUP_F) $(FV_LOOKUP_TB) $(SIM_TOP) aks_fv_lookup_tb \
	  $(SIM_SEED) $* > $(abspath $(FV_OUT))/sva-lookup-$*.log 2>&1; echo $$? > $(abspath $@)

$(FV_OUT)/sva-%.rc: $(FV_SOURCES)
	@mkdir -p $(FV_OUT)/sva-$*
	@echo "formal assertions, seed $*"
	@cd $(FV_OUT)/sva-$* && $(SIM_RUN) -f $(FV_FILES) $(FV_TB) $(SIM_TOP) aks_fv_tb $(SIM_SEED) $* \
	  > $(abspath $(FV_OUT))/sva-$*.log 2>&1; echo $$? > $(abspath $@)
