# ============================================================================
# formal.mk
# Proofs of Aksu-ACL units and their assertion runs
# ============================================================================

ACL_FV_DIR   := $(AKS_ROOT)/dv/acl/formal
ACL_FV_OUT   := $(ACL_OUT)/formal
ACL_FV_FILES := $(ACL_FV_DIR)/files.f
ACL_FV_TB    := $(ACL_FV_DIR)/aks_fv_tb.sv

ACL_FV_TOP_FILES := $(ACL_FV_DIR)/files_top.f
ACL_FV_TOP_TB    := $(ACL_FV_DIR)/aks_fv_top_tb.sv

# ----------------------------------------------------------------------------
# Proof scripts and their tasks
# ----------------------------------------------------------------------------
# Units in aks_formal.sby, and bubble order, flow and status order in
# aks_formal_top.sby. Task names must differ across scripts, because they
# share ACL_FV_OUT.
ACL_FV_SCRIPTS    := unit top
ACL_FV_unit_SBY   := $(ACL_FV_DIR)/aks_formal.sby
ACL_FV_unit_TASKS := count_e8 resolve_e8 resolve_e16 cover_count cover_resolve
ACL_FV_top_SBY    := $(ACL_FV_DIR)/aks_formal_top.sby
ACL_FV_top_TASKS  := acl_order acl_status acl_gate cover_acl_order cover_acl_status cover_acl_gate

ACL_FV_TASKS = $(foreach script,$(ACL_FV_SCRIPTS),$(ACL_FV_$(script)_TASKS))

# Script of a task
acl_fv_sby = $(firstword $(foreach script,$(ACL_FV_SCRIPTS), \
               $(if $(filter $(1),$(ACL_FV_$(script)_TASKS)),$(ACL_FV_$(script)_SBY))))

# Assertion runs: seeds of the unit wrappers at 64 entries with the RTL's
# assertions on, seeds at the proof size of 8 entries, where the RTL's size
# checks must be off, and seeds of the top-level wrappers at 64 entries
ACL_FV_SEEDS     := 1 2 3
ACL_FV_E8_SEEDS  := 1
ACL_FV_TOP_SEEDS := 1 2 3
ACL_FV_RUNS      := $(ACL_FV_SEEDS) $(addprefix e8-,$(ACL_FV_E8_SEEDS)) $(addprefix top-,$(ACL_FV_TOP_SEEDS))

ACL_FV_SOURCES := $(foreach script,$(ACL_FV_SCRIPTS),$(ACL_FV_$(script)_SBY)) $(ACL_FV_FILES) \
                  $(ACL_FV_TB) $(ACL_FV_TOP_FILES) $(ACL_FV_TOP_TB) $(wildcard $(ACL_FV_DIR)/aks_fv_*.sv) \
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
$(ACL_FV_OUT)/sva-top-%.rc: $(ACL_FV_SOURCES)
	@mkdir -p $(ACL_FV_OUT)/sva-top-$*
	@echo "formal top-level assertions, seed $*"
	@cd $(ACL_FV_OUT)/sva-top-$* && $(SIM_RUN) -f $(ACL_FV_TOP_FILES) $(ACL_FV_TOP_TB) $(SIM_TOP) aks_fv_top_tb \
	  $(SIM_SEED) $* > $(abspath $(ACL_FV_OUT))/sva-top-$*.log 2>&1; echo $$? > $(abspath $@)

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
