# ============================================================================
# formal.mk
# Proofs of Aksu-ACL units and their assertion runs
# ============================================================================

ACL_FV_DIR   := $(AKS_ROOT)/dv/acl/formal
ACL_FV_OUT   := $(ACL_OUT)/formal
ACL_FV_FILES := $(ACL_FV_DIR)/files.f
ACL_FV_TB    := $(ACL_FV_DIR)/aks_fv_tb.sv

# ----------------------------------------------------------------------------
# Proof scripts and their tasks
# ----------------------------------------------------------------------------
# Another script joins by adding its name to ACL_FV_SCRIPTS and setting
# ACL_FV_<name>_SBY and ACL_FV_<name>_TASKS here, above the rules. Task names
# must differ across scripts, because they share ACL_FV_OUT.
ACL_FV_SCRIPTS    := unit
ACL_FV_unit_SBY   := $(ACL_FV_DIR)/aks_formal.sby
ACL_FV_unit_TASKS := count_e8 resolve_e8 resolve_e16 cover_count cover_resolve

ACL_FV_TASKS = $(foreach script,$(ACL_FV_SCRIPTS),$(ACL_FV_$(script)_TASKS))

# Script of a task
acl_fv_sby = $(firstword $(foreach script,$(ACL_FV_SCRIPTS), \
               $(if $(filter $(1),$(ACL_FV_$(script)_TASKS)),$(ACL_FV_$(script)_SBY))))

# Assertion runs: seeds at 64 entries with the RTL's assertions on, and seeds
# at the proof size of 8 entries, where the RTL's size checks must be off
ACL_FV_SEEDS    := 1 2 3
ACL_FV_E8_SEEDS := 1
ACL_FV_RUNS     := $(ACL_FV_SEEDS) $(addprefix e8-,$(ACL_FV_E8_SEEDS))

ACL_FV_SOURCES := $(foreach script,$(ACL_FV_SCRIPTS),$(ACL_FV_$(script)_SBY)) $(ACL_FV_FILES) \
                  $(ACL_FV_TB) $(wildcard $(ACL_FV_DIR)/aks_fv_*.sv) \
                  $(wildcard $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh $(AKS_ROOT)/rtl/acl/*.sv)

formal-acl: $(addprefix $(ACL_FV_OUT)/task-,$(addsuffix .rc,$(ACL_FV_TASKS))) \
            $(addprefix $(ACL_FV_OUT)/sva-,$(addsuffix .rc,$(ACL_FV_RUNS)))
	@sh $(AKS_ROOT)/dv/lpm/formal/summary.sh $(ACL_FV_OUT) "$(ACL_FV_TASKS)" "$(ACL_FV_RUNS)"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes.
# A task missing from every script ends as ERROR.
$(ACL_FV_OUT)/task-%.rc: $(ACL_FV_SOURCES)
	@mkdir -p $(ACL_FV_OUT)
	@echo "formal $*"
	@sby -f -d $(ACL_FV_OUT)/$* $(call acl_fv_sby,$*) $* > $(ACL_FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(ACL_FV_OUT)/$*/status ]; then cut -d' ' -f1 $(ACL_FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(ACL_FV_OUT)/sva-e8-%.rc: $(ACL_FV_SOURCES)
	@mkdir -p $(ACL_FV_OUT)/sva-e8-$*
	@echo "formal assertions, 8 entries, seed $*"
	@cd $(ACL_FV_OUT)/sva-e8-$* && $(SIM_RUN) -f $(ACL_FV_FILES) $(ACL_FV_TB) \
	  +define+AKS_ASSERT_OFF +define+AKS_FV_ENTRY_COUNT=8 $(SIM_TOP) aks_fv_tb $(SIM_SEED) $* \
	  > $(abspath $(ACL_FV_OUT))/sva-e8-$*.log 2>&1; echo $$? > $(abspath $@)

$(ACL_FV_OUT)/sva-%.rc: $(ACL_FV_SOURCES)
	@mkdir -p $(ACL_FV_OUT)/sva-$*
	@echo "formal assertions, seed $*"
	@cd $(ACL_FV_OUT)/sva-$* && $(SIM_RUN) -f $(ACL_FV_FILES) $(ACL_FV_TB) $(SIM_TOP) aks_fv_tb \
	  $(SIM_SEED) $* > $(abspath $(ACL_FV_OUT))/sva-$*.log 2>&1; echo $$? > $(abspath $@)
