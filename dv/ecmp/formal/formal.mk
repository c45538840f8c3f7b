# ============================================================================
# formal.mk
# Proofs of Aksu-ECMP and their assertion runs
# ============================================================================

ECMP_FV_DIR   := $(AKS_ROOT)/dv/ecmp/formal
ECMP_FV_OUT   := $(ECMP_OUT)/formal
ECMP_FV_FILES := $(ECMP_FV_DIR)/files.f
ECMP_FV_TB    := $(ECMP_FV_DIR)/aks_fv_tb.sv

ECMP_FV_TOP_FILES := $(ECMP_FV_DIR)/files_top.f
ECMP_FV_TOP_TB    := $(ECMP_FV_DIR)/aks_fv_top_tb.sv

# ----------------------------------------------------------------------------
# Proof scripts and their tasks
# ----------------------------------------------------------------------------
# The activity unit and the bucket offset in aks_formal.sby, bubble order,
# result flow and status flow in aks_formal_top.sby. Task names must differ
# across scripts, because they share ECMP_FV_OUT. The longest proofs come
# first, so that make -j starts them first.
ECMP_FV_SCRIPTS    := top unit
ECMP_FV_top_SBY    := $(ECMP_FV_DIR)/aks_formal_top.sby
ECMP_FV_top_TASKS  := ecmp_order ecmp_status cover_ecmp_status cover_ecmp_order
ECMP_FV_unit_SBY   := $(ECMP_FV_DIR)/aks_formal.sby
ECMP_FV_unit_TASKS := activity_b1024 offset_b1024 offset_b16384 cover_activity cover_offset

ECMP_FV_TASKS = $(foreach script,$(ECMP_FV_SCRIPTS),$(ECMP_FV_$(script)_TASKS))

# Script of a task
ecmp_fv_sby = $(firstword $(foreach script,$(ECMP_FV_SCRIPTS), \
                $(if $(filter $(1),$(ECMP_FV_$(script)_TASKS)),$(ECMP_FV_$(script)_SBY))))

# Assertion runs: seeds of the unit wrappers and of the top-level wrappers at
# 64 groups and 1,024 buckets with the RTL's assertions on, and seeds of the
# top-level wrappers at the order proof's size, where the RTL's size checks
# must be off
ECMP_FV_SEEDS       := 1 2 3
ECMP_FV_TOP_SEEDS   := 1 2 3
ECMP_FV_SMALL_SEEDS := 1
ECMP_FV_RUNS        := $(ECMP_FV_SEEDS) $(addprefix top-,$(ECMP_FV_TOP_SEEDS)) \
                       $(addprefix small-,$(ECMP_FV_SMALL_SEEDS))

ECMP_FV_SOURCES := $(foreach script,$(ECMP_FV_SCRIPTS),$(ECMP_FV_$(script)_SBY)) $(ECMP_FV_FILES) \
                   $(ECMP_FV_TB) $(ECMP_FV_TOP_FILES) $(ECMP_FV_TOP_TB) \
                   $(wildcard $(ECMP_FV_DIR)/aks_fv_*.sv) \
                   $(wildcard $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh \
                              $(AKS_ROOT)/rtl/ecmp/*.sv)

formal-ecmp: $(addprefix $(ECMP_FV_OUT)/task-,$(addsuffix .rc,$(ECMP_FV_TASKS))) \
             $(addprefix $(ECMP_FV_OUT)/sva-,$(addsuffix .rc,$(ECMP_FV_RUNS)))
	@sh $(AKS_ROOT)/dv/lpm/formal/summary.sh $(ECMP_FV_OUT) "$(ECMP_FV_TASKS)" "$(ECMP_FV_RUNS)"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The .rc file holds the status that the proof ended with; only PASS passes.
# A task missing from every script ends as ERROR.
$(ECMP_FV_OUT)/task-%.rc: $(ECMP_FV_SOURCES)
	@mkdir -p $(ECMP_FV_OUT)
	@echo "formal $*"
	@sby -f -d $(ECMP_FV_OUT)/$* $(call ecmp_fv_sby,$*) $* > $(ECMP_FV_OUT)/task-$*.log 2>&1; \
	  if [ -f $(ECMP_FV_OUT)/$*/status ]; then cut -d' ' -f1 $(ECMP_FV_OUT)/$*/status > $@; \
	  else echo ERROR > $@; fi

# ----------------------------------------------------------------------------
# The same properties as concurrent assertions under random stimulus
# ----------------------------------------------------------------------------
$(ECMP_FV_OUT)/sva-top-%.rc: $(ECMP_FV_SOURCES)
	@mkdir -p $(ECMP_FV_OUT)/sva-top-$*
	@echo "formal top-level assertions, seed $*"
	@cd $(ECMP_FV_OUT)/sva-top-$* && $(SIM_RUN) -f $(ECMP_FV_TOP_FILES) $(ECMP_FV_TOP_TB) \
	  $(SIM_TOP) aks_fv_top_tb $(SIM_SEED) $* > $(abspath $(ECMP_FV_OUT))/sva-top-$*.log 2>&1; \
	  echo $$? > $(abspath $@)

$(ECMP_FV_OUT)/sva-small-%.rc: $(ECMP_FV_SOURCES)
	@mkdir -p $(ECMP_FV_OUT)/sva-small-$*
	@echo "formal top-level assertions, proof size, seed $*"
	@cd $(ECMP_FV_OUT)/sva-small-$* && $(SIM_RUN) -f $(ECMP_FV_TOP_FILES) $(ECMP_FV_TOP_TB) \
	  +define+AKS_ASSERT_OFF +define+AKS_FV_SMALL $(SIM_TOP) aks_fv_top_tb $(SIM_SEED) $* \
	  > $(abspath $(ECMP_FV_OUT))/sva-small-$*.log 2>&1; echo $$? > $(abspath $@)

$(ECMP_FV_OUT)/sva-%.rc: $(ECMP_FV_SOURCES)
	@mkdir -p $(ECMP_FV_OUT)/sva-$*
	@echo "formal assertions, seed $*"
	@cd $(ECMP_FV_OUT)/sva-$* && $(SIM_RUN) -f $(ECMP_FV_FILES) $(ECMP_FV_TB) $(SIM_TOP) aks_fv_tb \
	  $(SIM_SEED) $* > $(abspath $(ECMP_FV_OUT))/sva-$*.log 2>&1; echo $$? > $(abspath $@)
