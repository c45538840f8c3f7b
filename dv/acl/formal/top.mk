# ============================================================================
# top.mk
# ACL bubble order and flow proofs, and their assertion runs
# ============================================================================

ACL_FV_OUT       ?= $(ACL_OUT)/formal
ACL_FV_TOP_DIR   := $(AKS_ROOT)/dv/acl/formal
ACL_FV_TOP_SBY   := $(ACL_FV_TOP_DIR)/aks_formal_top.sby
ACL_FV_TOP_FILES := $(ACL_FV_TOP_DIR)/files_top.f
ACL_FV_TOP_TB    := $(ACL_FV_TOP_DIR)/aks_fv_top_tb.sv

# Tasks of aks_formal_top.sby, proofs first, then the reachability covers
ACL_FV_TOP_TASKS := acl_order acl_status acl_gate cover_acl_order cover_acl_status cover_acl_gate

# Seeds of the assertion runs of aks_fv_top_tb.sv
ACL_FV_TOP_SEEDS := 1 2 3

ACL_FV_TOP_SOURCES := $(ACL_FV_TOP_SBY) $(ACL_FV_TOP_FILES) $(ACL_FV_TOP_TB) \
                      $(wildcard $(ACL_FV_TOP_DIR)/aks_fv_acl_*.sv) \
                      $(wildcard $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh $(AKS_ROOT)/rtl/acl/*.sv)

ACL_FV_TOP_TASK_RC := $(addprefix $(ACL_FV_OUT)/task-,$(addsuffix .rc,$(ACL_FV_TOP_TASKS)))
ACL_FV_TOP_SVA_RC  := $(addprefix $(ACL_FV_OUT)/sva-top-,$(addsuffix .rc,$(ACL_FV_TOP_SEEDS)))
ACL_FV_TOP_RESULTS := $(ACL_FV_TOP_TASK_RC) $(ACL_FV_TOP_SVA_RC)

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes
$(ACL_FV_TOP_TASK_RC): $(ACL_FV_OUT)/task-%.rc: $(ACL_FV_TOP_SOURCES)
	@mkdir -p $(ACL_FV_OUT)
	@echo "formal $*"
	@sby -f -d $(ACL_FV_OUT)/$* $(ACL_FV_TOP_SBY) $* > $(ACL_FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(ACL_FV_OUT)/$*/status ]; then cut -d' ' -f1 $(ACL_FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(ACL_FV_TOP_SVA_RC): $(ACL_FV_OUT)/sva-top-%.rc: $(ACL_FV_TOP_SOURCES)
	@mkdir -p $(ACL_FV_OUT)/sva-top-$*
	@echo "formal top assertions, seed $*"
	@cd $(ACL_FV_OUT)/sva-top-$* && $(SIM_RUN) -f $(ACL_FV_TOP_FILES) $(ACL_FV_TOP_TB) $(SIM_TOP) aks_fv_top_tb \
	  $(SIM_SEED) $* > $(abspath $(ACL_FV_OUT))/sva-top-$*.log 2>&1; echo $$? > $(abspath $@)
