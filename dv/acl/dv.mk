# ============================================================================
# dv.mk
# Top-level and unit tests of Aksu-ACL in two simulators
# ============================================================================

ACL_DV      := $(AKS_ROOT)/dv/acl
ACL_DV_OUT  := $(ACL_OUT)/dv
ACL_RUNS    := $(ACL_DV_OUT)/run
ACL_TB      := $(ACL_DV)/tb/aks_acl_tb.f
ACL_RTL     := $(AKS_ROOT)/$(build_files_acl512)
ACL_KNOWN   := $(ACL_DV)/known_issues.txt

# ----------------------------------------------------------------------------
# Test list: size:test:seed:simulator
# ----------------------------------------------------------------------------
# The size names ENTRY_COUNT and, after a b, BANK_COUNT where it is not 4
# (acl64, acl512, acl256b8). random_init runs on several seeds in each
# simulator, because its start state follows the seed.
ACL_DIRECTED := \
  empty_table \
  all_match \
  equal_priority \
  priority_extremes \
  entry_bounds \
  range_change \
  replace_hot_entry \
  default_behind_write \
  read_clear_offsets \
  counter_spacing \
  bad_commands \
  cmd_fifo_full \
  status_fifo_full \
  first_key_after_clear \
  register_access \
  reset_traffic \
  reset_commands \
  latency \
  command_latency \
  throughput \
  throughput_commands \
  update_wait_race \
  int_status_race \
  refused_push_race \
  push_issue_race \
  control_race \
  reset_known \
  axil_protocol \
  axil_overlap

# Directed tests depend on ENTRY_COUNT through entry bounds, banks and the
# clear, so they run at the smallest and the shipped size
ACL_TESTS := \
  $(foreach test,$(ACL_DIRECTED),acl512:$(test):1:sim acl512:$(test):1:verilator) \
  $(foreach test,$(filter-out throughput_commands command_latency,$(ACL_DIRECTED)),acl64:$(test):2:sim) \
  acl512:random_rules:11:sim \
  acl512:random_rules:12:sim \
  acl512:random_rules:13:sim \
  acl512:random_rules:14:verilator \
  acl512:random_rules:15:verilator \
  acl64:random_rules:16:sim \
  acl1024:random_rules:17:sim \
  acl512:random_init:21:sim \
  acl512:random_init:22:sim \
  acl512:random_init:23:verilator \
  acl512:random_init:24:verilator \
  acl64:random_init:25:sim \
  acl1024:random_init:26:sim \
  acl1024:all_match:3:sim \
  acl1024:equal_priority:3:sim \
  acl1024:entry_bounds:3:sim \
  acl1024:first_key_after_clear:3:sim \
  acl1024:latency:3:sim \
  acl1024:throughput:3:sim \
  acl256b8:equal_priority:6:sim \
  acl256b8:all_match:6:sim \
  acl256b8:random_rules:6:sim \
  acl128b1:equal_priority:7:sim \
  acl128b1:all_match:7:sim \
  acl128b1:random_rules:7:sim \
  acl64:throughput:4:verilator \
  acl64:latency:4:verilator \
  acl1024:throughput:5:verilator \
  acl1024:latency:5:verilator \
  acl512:reset_in_clear:1:sim \
  acl512:reset_in_clear:1:verilator \
  acl512:axil_reset_split:1:sim \
  acl512:axil_reset_split:1:verilator

# Unit testbenches of the hit counters and the priority resolver
ACL_UNIT_TESTS := \
  acl512:unit_count:31:sim \
  acl64:unit_count:32:sim \
  acl1024:unit_count:33:sim \
  acl512:unit_resolve:34:sim \
  acl64b1:unit_resolve:35:sim \
  acl1024b8:unit_resolve:36:sim

acl_unit_files_unit_count   := $(ACL_DV)/unit/count/files.f
acl_unit_top_unit_count     := tb_aks_acl_count
acl_unit_files_unit_resolve := $(ACL_DV)/unit/resolve/files.f
acl_unit_top_unit_resolve   := tb_aks_acl_resolve

acl_size   = $(subst b, ,$(patsubst acl%,%,$(1)))
acl_define = +define+AKS_TB_ENTRY_COUNT=$(word 1,$(call acl_size,$(1))) \
  $(if $(word 2,$(call acl_size,$(1))),+define+AKS_TB_BANK_COUNT=$(word 2,$(call acl_size,$(1))))

ACL_SELECTED      := $(foreach test,$(ACL_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
ACL_UNIT_SELECTED := $(foreach test,$(ACL_UNIT_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
ACL_RC_FILES      := $(foreach test,$(ACL_SELECTED) $(ACL_UNIT_SELECTED),$(ACL_RUNS)/$(call dv_stem,$(test)).rc)
ACL_SOURCES       := $(wildcard $(AKS_ROOT)/rtl/acl/*.sv $(AKS_ROOT)/rtl/acl/*.f $(AKS_ROOT)/rtl/common/*.sv \
                       $(AKS_ROOT)/rtl/common/*.svh $(DV_COMMON)/*.sv $(DV_COMMON)/*.f $(ACL_DV)/tb/* \
                       $(ACL_DV)/tests/*.svh)

# ----------------------------------------------------------------------------
# Verilator models, one per size
# ----------------------------------------------------------------------------
# A model that fails to build is reported by the runs that need it
$(ACL_DV_OUT)/verilator/%/aks_acl_tb: $(ACL_SOURCES)
	@mkdir -p $(@D)
	@echo "verilator model $*"
	@verilator $(DV_VERILATOR_FLAGS) --top-module aks_acl_tb -f $(ACL_RTL) -f $(ACL_TB) \
	  $(call acl_define,$*) -Mdir $(@D) -o aks_acl_tb > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; rm -f $@)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run never stops make; its exit status goes to the .rc file for the
# summary. Random initial state covers the design only in the simulator of
# tools/sim.mk, and the whole model in Verilator.
acl_command_sim = $(SIM_RUN) -f $(ACL_RTL) -f $(ACL_TB) $(call acl_define,$(1)) \
  $(SIM_TOP) aks_acl_tb $(SIM_SEED) $(3) \
  $(if $(filter random_init,$(2)),$(call sim_random_init,$(3),aks_acl))

acl_command_verilator = $(abspath $(ACL_DV_OUT))/verilator/$(1)/aks_acl_tb +verilator+seed+$(3) \
  $(if $(filter random_init,$(2)),+verilator+rand+reset+2)

define acl_run_rule
$(ACL_RUNS)/$(call dv_stem,$(1)).rc: $(if $(filter verilator,$(call dv_field,4,$(1))),$(ACL_DV_OUT)/verilator/$(call dv_field,1,$(1))/aks_acl_tb)
	@mkdir -p $(ACL_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(ACL_RUNS)/$(call dv_stem,$(1)) && ulimit -f $(DV_LOG_LIMIT) && timeout $(DV_TIMEOUT) \
	  $(call acl_command_$(call dv_field,4,$(1)),$(call dv_field,1,$(1)),$(call dv_field,2,$(1)),$(call dv_field,3,$(1))) \
	  +TEST=$(call dv_field,2,$(1)) > $(abspath $(ACL_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(ACL_RUNS))/$(call dv_stem,$(1)).rc

$(call dv_check_rule,$(ACL_RUNS),$(call dv_stem,$(1)))
endef

define acl_unit_run_rule
$(ACL_RUNS)/$(call dv_stem,$(1)).rc:
	@mkdir -p $(ACL_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(ACL_RUNS)/$(call dv_stem,$(1)) && ulimit -f $(DV_LOG_LIMIT) && timeout $(DV_TIMEOUT) \
	  $(SIM_RUN) -f $(acl_unit_files_$(call dv_field,2,$(1))) $(call acl_define,$(call dv_field,1,$(1))) \
	  $(SIM_TOP) $(acl_unit_top_$(call dv_field,2,$(1))) $(SIM_SEED) $(call dv_field,3,$(1)) \
	  > $(abspath $(ACL_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(ACL_RUNS))/$(call dv_stem,$(1)).rc

$(call dv_check_rule,$(ACL_RUNS),$(call dv_stem,$(1)))
endef

$(foreach test,$(ACL_SELECTED),$(eval $(call acl_run_rule,$(test))))
$(foreach test,$(ACL_UNIT_SELECTED),$(eval $(call acl_unit_run_rule,$(test))))

# ----------------------------------------------------------------------------
# Block targets
# ----------------------------------------------------------------------------
test_summary_acl := --block acl $(ACL_DV_OUT)/tests.txt $(ACL_RUNS) $(ACL_KNOWN)

.PHONY: $(ACL_RC_FILES)

test-runs-acl: $(ACL_RC_FILES)
	@mkdir -p $(ACL_DV_OUT)
	@printf '%s\n' $(ACL_SELECTED) $(ACL_UNIT_SELECTED) > $(ACL_DV_OUT)/tests.txt

# The RTL of the macro build, with the macro and clock-gate models
test-checks-acl: $(addprefix macro-test-,$(ACL_BUILDS))

test-acl: test-runs-acl test-checks-acl
	@python3 $(DV_SUMMARY) $(test_summary_acl)
