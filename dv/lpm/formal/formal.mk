# ============================================================================
# formal.mk
# Proofs of the Aksu-LPM units and their assertion runs
# ============================================================================

LPM_FV_DIR        := $(AKS_ROOT)/dv/lpm/formal
LPM_FV_OUT        := $(LPM_OUT)/formal
LPM_FV_SBY        := $(LPM_FV_DIR)/aks_formal.sby
LPM_FV_LOOKUP_SBY := $(LPM_FV_DIR)/aks_formal_lookup.sby
LPM_FV_FILES      := $(LPM_FV_DIR)/files.f
LPM_FV_TB         := $(LPM_FV_DIR)/aks_fv_tb.sv
LPM_FV_LOOKUP_F   := $(LPM_FV_DIR)/files_lookup.f
LPM_FV_LOOKUP_TB  := $(LPM_FV_DIR)/aks_fv_lookup_tb.sv

# Tasks of aks_formal.sby, proofs first, then the reachability covers of
# each wrapper. LPM_FV_LOOKUP_TASKS names the tasks of aks_formal_lookup.sby.
# Task names must differ across the two files, because they share LPM_FV_OUT.
LPM_FV_TASKS := epoch_order fifo_d4 fifo_d3 reg_slice id_pool rr_arb_n4 rr_arb_n3 rr_arb_take \
                epoch_retire group_own rw_range rw_context \
                cover_fifo cover_slice cover_pool cover_arb cover_epoch \
                cover_retire cover_own cover_range cover_context
LPM_FV_LOOKUP_TASKS := cpl_order_s2 cpl_order_s1 read_id_n8 read_id_n4 cover_cpl cover_read_id
LPM_FV_ALL_TASKS    := $(LPM_FV_TASKS) $(LPM_FV_LOOKUP_TASKS)

# Seeds of the assertion runs of aks_fv_tb.sv, and of aks_fv_lookup_tb.sv
LPM_FV_SEEDS        := 1 2 3
LPM_FV_LOOKUP_SEEDS := 1 2 3
LPM_FV_ALL_SEEDS    := $(LPM_FV_SEEDS) $(addprefix lookup-,$(LPM_FV_LOOKUP_SEEDS))

LPM_FV_SOURCES := $(LPM_FV_SBY) $(wildcard $(LPM_FV_LOOKUP_SBY)) $(LPM_FV_FILES) $(LPM_FV_TB) \
                  $(wildcard $(LPM_FV_LOOKUP_F) $(LPM_FV_LOOKUP_TB)) $(wildcard $(LPM_FV_DIR)/aks_fv_*.sv) \
                  $(wildcard $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh $(AKS_ROOT)/rtl/lpm/*.sv)

formal-lpm: $(addprefix $(LPM_FV_OUT)/task-,$(addsuffix .rc,$(LPM_FV_ALL_TASKS))) \
            $(addprefix $(LPM_FV_OUT)/sva-,$(addsuffix .rc,$(LPM_FV_ALL_SEEDS)))
	@sh $(LPM_FV_DIR)/summary.sh $(LPM_FV_OUT) "$(LPM_FV_ALL_TASKS)" "$(LPM_FV_ALL_SEEDS)"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes.
# A task takes its script from the file that lists it.
LPM_FV_TASK_SBY = $(LPM_FV_SBY)
$(addprefix $(LPM_FV_OUT)/task-,$(addsuffix .rc,$(LPM_FV_LOOKUP_TASKS))): LPM_FV_TASK_SBY = $(LPM_FV_LOOKUP_SBY)

$(LPM_FV_OUT)/task-%.rc: $(LPM_FV_SOURCES)
	@mkdir -p $(LPM_FV_OUT)
	@echo "formal $*"
	@sby -f -d $(LPM_FV_OUT)/$* $(LPM_FV_TASK_SBY) $* > $(LPM_FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(LPM_FV_OUT)/$*/status ]; then cut -d' ' -f1 $(LPM_FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(LPM_FV_OUT)/sva-lookup-%.rc: $(LPM_FV_SOURCES)
	@mkdir -p $(LPM_FV_OUT)/sva-lookup-$*
	@echo "formal lookup assertions, seed $*"
	@cd $(LPM_FV_OUT)/sva-lookup-$* && $(SIM_RUN) -f $(LPM_FV_LOOKUP_F) $(LPM_FV_LOOKUP_TB) $(SIM_TOP) aks_fv_lookup_tb \
	  $(SIM_SEED) $* > $(abspath $(LPM_FV_OUT))/sva-lookup-$*.log 2>&1; echo $$? > $(abspath $@)

$(LPM_FV_OUT)/sva-%.rc: $(LPM_FV_SOURCES)
	@mkdir -p $(LPM_FV_OUT)/sva-$*
	@echo "formal assertions, seed $*"
	@cd $(LPM_FV_OUT)/sva-$* && $(SIM_RUN) -f $(LPM_FV_FILES) $(LPM_FV_TB) $(SIM_TOP) aks_fv_tb $(SIM_SEED) $* \
	  > $(abspath $(LPM_FV_OUT))/sva-$*.log 2>&1; echo $$? > $(abspath $@)
