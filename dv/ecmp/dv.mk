# ============================================================================
# dv.mk
# Top-level and unit tests of Aksu-ECMP in two simulators
# ============================================================================

ECMP_OUT    ?= $(BUILD)/ecmp
ECMP_DV     := $(AKS_ROOT)/dv/ecmp
ECMP_DV_OUT := $(ECMP_OUT)/dv
ECMP_RUNS   := $(ECMP_DV_OUT)/run
ECMP_TB     := $(ECMP_DV)/tb/aks_ecmp_tb.f
ECMP_RTL    := $(AKS_ROOT)/rtl/ecmp/aks_ecmp.f
ECMP_KNOWN  := $(ECMP_DV)/known_issues.txt

# ----------------------------------------------------------------------------
# Test builds: GROUP_COUNT and BUCKET_COUNT
# ----------------------------------------------------------------------------
# ecmp is the shipped size, ecmp1k the smallest, ecmp4k the size at which
# one region can span every bucket, and ecmpg4k has more groups than
# buckets, so the last sweep steps clear descriptors alone
ecmp_groups_ecmp     := 1024
ecmp_buckets_ecmp   := 8192
ecmp_groups_ecmp1k  := 64
ecmp_buckets_ecmp1k := 1024
ecmp_groups_ecmp4k  := 256
ecmp_buckets_ecmp4k := 4096
ecmp_groups_ecmpg4k  := 4096
ecmp_buckets_ecmpg4k := 1024

ecmp_define = +define+AKS_TB_GROUP_COUNT=$(ecmp_groups_$(1)) \
  +define+AKS_TB_BUCKET_COUNT=$(ecmp_buckets_$(1))

# ----------------------------------------------------------------------------
# Test list: build:test:seed:simulator
# ----------------------------------------------------------------------------
# Directed tests run at the shipped size in both simulators and at the two
# other sizes in the simulator of tools/sim.mk
ECMP_DIRECTED := \
  region_sizes \
  group_bounds \
  invalid_entries \
  idle_spacing \
  activity_clear_offsets \
  shared_row_migrations \
  idle_retry \
  set_hash_traffic \
  fragments \
  seed_extremes \
  field_enables \
  update_wait_limits \
  cmd_fifo_full \
  status_fifo_full \
  bad_commands \
  register_access

# Performance and procedure tests, at the shipped size in both simulators
ECMP_SHIPPED := \
  reset_traffic \
  reset_commands \
  reset_first_cycle \
  region_switch \
  migration_forced \
  migration_light \
  throughput \
  throughput_commands \
  latency \
  command_latency \
  weight_accuracy \
  seed_independence

# random_init runs on several seeds, because its start state follows the seed
ECMP_TESTS := \
  $(foreach test,$(ECMP_DIRECTED),ecmp:$(test):1:sim ecmp:$(test):1:verilator \
    ecmp1k:$(test):2:sim ecmp4k:$(test):3:sim) \
  $(foreach test,$(ECMP_SHIPPED),ecmp:$(test):1:sim ecmp:$(test):1:verilator) \
  ecmp1k:smoke:1:sim \
  ecmp1k:smoke:1:verilator \
  ecmp:random_traffic:11:sim \
  ecmp:random_traffic:12:sim \
  ecmp:random_traffic:13:verilator \
  ecmp:random_traffic:14:verilator \
  ecmp1k:random_traffic:15:sim \
  ecmp1k:random_traffic:16:verilator \
  ecmp4k:random_traffic:17:sim \
  ecmp:random_init:21:sim \
  ecmp:random_init:22:verilator \
  ecmp1k:random_init:23:sim \
  ecmp1k:random_init:24:verilator \
  ecmp1k:reset_traffic:2:sim \
  ecmp1k:reset_first_cycle:2:sim \
  ecmp4k:reset_first_cycle:3:sim \
  ecmpg4k:smoke:1:sim \
  ecmpg4k:group_bounds:4:sim \
  ecmpg4k:reset_first_cycle:4:sim \
  ecmpg4k:random_traffic:18:sim \
  ecmp:axil_reset_split:1:sim \
  ecmp:axil_reset_split:1:verilator

# Unit testbenches: unit_NAME runs tb_aks_ecmp_NAME from dv/ecmp/unit/NAME
ECMP_UNIT_TESTS := \
  ecmp:unit_hash:31:sim \
  ecmp:unit_activity:32:sim \
  ecmp1k:unit_activity:33:sim \
  ecmp4k:unit_activity:34:sim

ECMP_SELECTED      := $(foreach test,$(ECMP_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
ECMP_UNIT_SELECTED := $(foreach test,$(ECMP_UNIT_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
ECMP_RC_FILES      := $(foreach test,$(ECMP_SELECTED) $(ECMP_UNIT_SELECTED),$(ECMP_RUNS)/$(call dv_stem,$(test)).rc)
ECMP_SOURCES       := $(wildcard $(AKS_ROOT)/rtl/ecmp/*.sv $(AKS_ROOT)/rtl/ecmp/*.f \
                        $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh $(DV_COMMON)/*.sv \
                        $(DV_COMMON)/*.f $(ECMP_DV)/tb/* $(ECMP_DV)/tests/*.svh)

ecmp_unit_name = $(patsubst unit_%,%,$(1))

# ----------------------------------------------------------------------------
# Verilator models, one per build
# ----------------------------------------------------------------------------
# A model that fails to build is reported by the runs that need it
$(ECMP_DV_OUT)/verilator/%/aks_ecmp_tb: $(ECMP_SOURCES)
	@mkdir -p $(@D)
	@echo "verilator model $*"
	@verilator $(DV_VERILATOR_FLAGS) --top-module aks_ecmp_tb -f $(ECMP_RTL) -f $(ECMP_TB) \
	  $(call ecmp_define,$*) -Mdir $(@D) -o aks_ecmp_tb > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; rm -f $@)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run never stops make; its exit status goes to the .rc file for the
# summary. Random initial state covers the design only in the simulator of
# tools/sim.mk, and the whole model in Verilator.
ecmp_command_sim = $(SIM_RUN) -f $(ECMP_RTL) -f $(ECMP_TB) $(call ecmp_define,$(1)) \
  $(SIM_TOP) aks_ecmp_tb $(SIM_SEED) $(3) \
  $(if $(filter random_init,$(2)),$(call sim_random_init,$(3),aks_ecmp))

ecmp_command_verilator = $(abspath $(ECMP_DV_OUT))/verilator/$(1)/aks_ecmp_tb +verilator+seed+$(3) \
  $(if $(filter random_init,$(2)),+verilator+rand+reset+2)

define ecmp_run_rule
$(ECMP_RUNS)/$(call dv_stem,$(1)).rc: $(if $(filter verilator,$(call dv_field,4,$(1))),$(ECMP_DV_OUT)/verilator/$(call dv_field,1,$(1))/aks_ecmp_tb)
	@mkdir -p $(ECMP_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(ECMP_RUNS)/$(call dv_stem,$(1)) && ulimit -f $(DV_LOG_LIMIT) && timeout $(DV_TIMEOUT) \
	  $(call ecmp_command_$(call dv_field,4,$(1)),$(call dv_field,1,$(1)),$(call dv_field,2,$(1)),$(call dv_field,3,$(1))) \
	  +TEST=$(call dv_field,2,$(1)) > $(abspath $(ECMP_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(ECMP_RUNS))/$(call dv_stem,$(1)).rc

$(call dv_check_rule,$(ECMP_RUNS),$(call dv_stem,$(1)))
endef

define ecmp_unit_run_rule
$(ECMP_RUNS)/$(call dv_stem,$(1)).rc:
	@mkdir -p $(ECMP_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(ECMP_RUNS)/$(call dv_stem,$(1)) && ulimit -f $(DV_LOG_LIMIT) && timeout $(DV_TIMEOUT) \
	  $(SIM_RUN) -f $(ECMP_DV)/unit/$(call ecmp_unit_name,$(call dv_field,2,$(1)))/files.f \
	  $(call ecmp_define,$(call dv_field,1,$(1))) \
	  $(SIM_TOP) tb_aks_ecmp_$(call ecmp_unit_name,$(call dv_field,2,$(1))) $(SIM_SEED) $(call dv_field,3,$(1)) \
	  > $(abspath $(ECMP_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(ECMP_RUNS))/$(call dv_stem,$(1)).rc

$(call dv_check_rule,$(ECMP_RUNS),$(call dv_stem,$(1)))
endef

$(foreach test,$(ECMP_SELECTED),$(eval $(call ecmp_run_rule,$(test))))
$(foreach test,$(ECMP_UNIT_SELECTED),$(eval $(call ecmp_unit_run_rule,$(test))))

# ----------------------------------------------------------------------------
# Block targets
# ----------------------------------------------------------------------------
test_summary_ecmp := --block ecmp $(ECMP_DV_OUT)/tests.txt $(ECMP_RUNS) $(ECMP_KNOWN)

.PHONY: $(ECMP_RC_FILES) test-runs-ecmp test-checks-ecmp test-ecmp

test-runs-ecmp: $(ECMP_RC_FILES)
	@mkdir -p $(ECMP_DV_OUT)
	@printf '%s\n' $(ECMP_SELECTED) $(ECMP_UNIT_SELECTED) > $(ECMP_DV_OUT)/tests.txt

# The RTL of the macro build, with the macro models
test-checks-ecmp: $(addprefix macro-test-,$(ECMP_BUILDS))

test-ecmp: test-runs-ecmp test-checks-ecmp
	@python3 $(DV_SUMMARY) $(test_summary_ecmp)
