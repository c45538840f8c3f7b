# ============================================================================
# dv.mk
# Top-level and unit tests of Aksu-LPM in two simulators
# ============================================================================

LPM_DV      := $(AKS_ROOT)/dv/lpm
LPM_DV_OUT  := $(LPM_OUT)/dv
LPM_RUNS    := $(LPM_DV_OUT)/run
LPM_TB      := $(LPM_DV)/tb/aks_tb.f
LPM_KNOWN   := $(LPM_DV)/known_issues.txt

# ----------------------------------------------------------------------------
# Test list: build:test:seed:simulator
# ----------------------------------------------------------------------------
# "sim" is the simulator of tools/sim.mk, which compiles and runs in one step
# and takes every test. "verilator" runs a model built once per build, which
# costs minutes, so it takes a few tests per build. random_init runs on two
# seeds per build in each simulator, because its start state follows the seed.
#
# Update-path tests. update_exhaustion runs with GROUP_COUNT 16 and
# update_model_u2 with GROUP_COUNT 2.
LPM_UPDATE_TESTS := \
  single:update_default_route:101:sim \
  single:update_short_over_groups:102:sim \
  single:update_collapse:103:sim \
  single:update_exhaustion:104:sim \
  single:update_group_read_error:105:sim \
  single:update_default_third_value:106:sim \
  single:update_cover_zero:107:sim \
  single:update_publish_error:108:sim \
  single:update_error_collapses:109:sim \
  single:update_id_exhaustion:110:sim \
  single:update_failed_delete:111:sim \
  single:update_access_errors:112:sim \
  single:update_reset:113:sim \
  single:update_fifo_full:114:sim \
  single:update_bad_commands:115:sim \
  single:update_status_order:116:sim \
  single:update_latency_40:117:sim \
  single:update_latency_250:118:sim \
  single:update_fill_overlap:146:sim \
  single:update_fill_aligned:147:sim \
  single:update_fill_contention:149:sim \
  single:update_bound_fill:152:sim \
  single:update_bound_reads:153:sim \
  single:lookup_latency_urgent:156:sim \
  single:lookup_behind_updates:158:sim \
  single:lookup_behind_lookups:160:sim \
  single:lookup_bank_burst:161:sim \
  single:update_visit_error:163:sim \
  single:update_group_queue_full:148:sim \
  single:update_random:119:sim \
  single:update_model_u1:120:sim \
  single:update_model_u2:121:sim \
  single:update_model_u3:122:sim \
  single:update_model_u6:123:sim \
  single:update_model_m1:124:sim \
  single:update_model_m3:125:sim \
  single:update_model_m4:126:sim \
  single:update_model_m5:127:sim \
  single:update_model_ce1:128:sim \
  vrf:update_default_route:201:sim \
  vrf:update_short_over_groups:202:sim \
  vrf:update_collapse:203:sim \
  vrf:update_exhaustion:204:sim \
  vrf:update_group_read_error:205:sim \
  vrf:update_default_third_value:206:sim \
  vrf:update_cover_zero:207:sim \
  vrf:update_publish_error:208:sim \
  vrf:update_error_collapses:209:sim \
  vrf:update_id_exhaustion:210:sim \
  vrf:update_failed_delete:211:sim \
  vrf:update_access_errors:212:sim \
  vrf:update_reset:213:sim \
  vrf:update_fifo_full:214:sim \
  vrf:update_bad_commands:215:sim \
  vrf:update_status_order:216:sim \
  vrf:update_latency_40:217:sim \
  vrf:update_latency_250:218:sim \
  vrf:update_fill_overlap:246:sim \
  vrf:update_fill_aligned:247:sim \
  vrf:update_fill_contention:249:sim \
  vrf:update_bound_fill:252:sim \
  vrf:update_bound_reads:253:sim \
  vrf:lookup_latency_urgent:256:sim \
  vrf:lookup_behind_updates:258:sim \
  vrf:lookup_behind_lookups:260:sim \
  vrf:lookup_bank_burst:261:sim \
  vrf:update_visit_error:263:sim \
  vrf:update_group_queue_full:248:sim \
  vrf:update_random:219:sim \
  vrf:update_model_u1:220:sim \
  vrf:update_model_u2:221:sim \
  vrf:update_model_u3:222:sim \
  vrf:update_model_u6:223:sim \
  vrf:update_model_m1:224:sim \
  vrf:update_model_m3:225:sim \
  vrf:update_model_m4:226:sim \
  vrf:update_model_m5:227:sim \
  vrf:update_model_ce1:228:sim \
  vrf:update_held_stream:231:sim \
  single:register_errors:141:sim \
  vrf:register_errors:241:sim \
  vrf:update_quarantine_full:237:sim \
  single:update_visit_full:136:sim \
  vrf:update_visit_full:238:sim \
  single:update_group_snapshot:142:sim \
  vrf:update_group_snapshot:242:sim \
  single:group_snapshot_hold:143:sim \
  vrf:group_snapshot_hold:243:sim \
  single:update_group_snapshot:144:verilator \
  vrf:update_group_snapshot:244:verilator \
  single:group_snapshot_hold:145:verilator \
  vrf:group_snapshot_hold:245:verilator \
  single:update_random:132:sim \
  vrf:update_random:232:sim \
  single:update_wide_add:133:verilator \
  vrf:update_wide_add:233:verilator \
  single:update_random:134:verilator \
  vrf:update_random:234:verilator \
  single:update_throughput:135:verilator \
  vrf:update_throughput:235:verilator \
  vrf:update_throughput_one:236:verilator \
  single:update_fill_contention:151:verilator \
  vrf:update_fill_contention:251:verilator \
  single:update_bound_fill:154:verilator \
  single:update_bound_reads:155:verilator \
  vrf:update_bound_fill:254:verilator \
  vrf:update_bound_reads:255:verilator \
  single:lookup_latency_urgent:157:verilator \
  vrf:lookup_latency_urgent:257:verilator \
  single:lookup_behind_updates:159:verilator \
  single:lookup_bank_burst:162:verilator

LPM_TESTS := \
  single:static_direct:1:sim \
  single:static_group:2:sim \
  single:reorder:3:sim \
  single:slverr_first:4:sim \
  single:slverr_group:5:sim \
  single:reset_traffic:6:sim \
  single:random_init:7:sim \
  single:latency:8:sim \
  single:default_route:9:sim \
  single:throughput:10:sim \
  single:throughput:11:verilator \
  single:static_group:12:verilator \
  single:random_init:13:verilator \
  single:random_init:14:sim \
  single:random_init:14:verilator \
  vrf:static_direct:21:sim \
  vrf:static_group:22:sim \
  vrf:reorder:23:sim \
  vrf:backpressure:24:sim \
  vrf:slverr_first:25:sim \
  vrf:slverr_group:26:sim \
  vrf:reset_traffic:27:sim \
  vrf:random_init:28:sim \
  vrf:latency:29:sim \
  vrf:default_route:30:sim \
  vrf:throughput:31:sim \
  vrf:throughput_one:32:sim \
  vrf:throughput:33:verilator \
  vrf:throughput_one:34:verilator \
  vrf:static_group:35:verilator \
  vrf:random_init:36:verilator \
  vrf:random_init:37:sim \
  vrf:random_init:37:verilator \
  single:axil_reset_split:15:sim \
  vrf:axil_reset_split:38:sim \
  $(LPM_UPDATE_TESTS)


# ----------------------------------------------------------------------------
# Unit testbenches, reported with the top-level tests
# ----------------------------------------------------------------------------
# build:test:seed:simulator; the build names the stream count of the unit
LPM_UNIT_TESTS := \
  single:unit_cpl_buf:1:sim \
  vrf:unit_cpl_buf:2:sim \
  single:unit_range_write:1:sim

lpm_unit_files_unit_cpl_buf     := $(LPM_DV)/unit/cpl_buf/files.f
lpm_unit_top_unit_cpl_buf       := tb_aks_cpl_buf
lpm_unit_files_unit_range_write := $(LPM_DV)/unit/range_write/files.f
lpm_unit_top_unit_range_write   := tb_aks_range_write
lpm_unit_define_single          := +define+AKS_TB_STREAM_COUNT=1
lpm_unit_define_vrf             := +define+AKS_TB_STREAM_COUNT=2

# ----------------------------------------------------------------------------
# Selection
# ----------------------------------------------------------------------------
lpm_define = $(if $(filter vrf,$(1)),+define+AKS_TB_VRF)

LPM_SELECTED := $(foreach test,$(LPM_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
LPM_UNIT_SELECTED := $(foreach test,$(LPM_UNIT_TESTS),$(if $(filter $(call dv_field,4,$(test)),$(DV_SIMULATORS)),$(test)))
LPM_RC_FILES := $(foreach test,$(LPM_SELECTED) $(LPM_UNIT_SELECTED),$(LPM_RUNS)/$(call dv_stem,$(test)).rc)
LPM_SOURCES  := $(wildcard $(AKS_ROOT)/rtl/common/*.sv $(AKS_ROOT)/rtl/common/*.svh \
                  $(AKS_ROOT)/rtl/lpm/*.sv $(AKS_ROOT)/rtl/lpm/*.f $(AKS_ROOT)/dv/common/*.sv \
                  $(LPM_DV)/tb/* $(LPM_DV)/tests/*.svh)

# ----------------------------------------------------------------------------
# Verilator models, one per build
# ----------------------------------------------------------------------------
# A model that fails to build is reported by the runs that need it.
$(LPM_DV_OUT)/verilator/%/aks_tb: $(LPM_SOURCES)
	@mkdir -p $(@D)
	@echo "verilator model $*"
	@verilator $(DV_VERILATOR_FLAGS) --top-module aks_tb -f $(AKS_ROOT)/$(build_files_$*) -f $(LPM_TB) \
	  $(call lpm_define,$*) -Mdir $(@D) -o aks_tb > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; rm -f $@)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run never stops make; its exit status goes to the .rc file for the summary.
# A run whose log passes DV_LOG_LIMIT (blocks of ulimit -f) is stopped and
# counts as crashed.
# Random initial state covers the design only in the simulator of tools/sim.mk,
# and the whole model in Verilator.
lpm_command_sim = $(SIM_RUN) -f $(AKS_ROOT)/$(build_files_$(1)) -f $(LPM_TB) $(call lpm_define,$(1)) \
  $(SIM_TOP) aks_tb $(SIM_SEED) $(3) \
  $(if $(filter random_init,$(2)),$(call sim_random_init,$(3),$(build_top_$(1)))) \
  $(if $(filter update_exhaustion,$(2)),+define+AKS_TB_GROUP_COUNT=16) \
  $(if $(filter update_model_u2,$(2)),+define+AKS_TB_GROUP_COUNT=2)

lpm_command_verilator = $(abspath $(LPM_DV_OUT))/verilator/$(1)/aks_tb +verilator+seed+$(3) \
  $(if $(filter random_init,$(2)),+verilator+rand+reset+2)

# The run, and check-<run>, which fails make when the run fails
define lpm_run_rule
$(LPM_RUNS)/$(call dv_stem,$(1)).rc: $(if $(filter verilator,$(call dv_field,4,$(1))),$(LPM_DV_OUT)/verilator/$(call dv_field,1,$(1))/aks_tb)
	@mkdir -p $(LPM_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(LPM_RUNS)/$(call dv_stem,$(1)) && ulimit -f $(DV_LOG_LIMIT) && timeout $(DV_TIMEOUT) \
	  $(call lpm_command_$(call dv_field,4,$(1)),$(call dv_field,1,$(1)),$(call dv_field,2,$(1)),$(call dv_field,3,$(1))) \
	  +TEST=$(call dv_field,2,$(1)) +CASES=$(DV_CASES) > $(abspath $(LPM_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(LPM_RUNS))/$(call dv_stem,$(1)).rc

$(call dv_check_rule,$(LPM_RUNS),$(call dv_stem,$(1)))
endef

define lpm_unit_run_rule
$(LPM_RUNS)/$(call dv_stem,$(1)).rc:
	@mkdir -p $(LPM_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(LPM_RUNS)/$(call dv_stem,$(1)) && timeout $(DV_TIMEOUT) \
	  $(SIM_RUN) -f $(AKS_ROOT)/$(build_files_single) -f $(lpm_unit_files_$(call dv_field,2,$(1))) \
	  $(lpm_unit_define_$(call dv_field,1,$(1))) $(SIM_TOP) $(lpm_unit_top_$(call dv_field,2,$(1))) \
	  $(SIM_SEED) $(call dv_field,3,$(1)) > $(abspath $(LPM_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(LPM_RUNS))/$(call dv_stem,$(1)).rc
endef

$(foreach test,$(LPM_SELECTED),$(eval $(call lpm_run_rule,$(test))))
$(foreach test,$(LPM_UNIT_SELECTED),$(eval $(call lpm_unit_run_rule,$(test))))

# ----------------------------------------------------------------------------
# Block targets
# ----------------------------------------------------------------------------
test_summary_lpm := --block lpm $(LPM_DV_OUT)/tests.txt $(LPM_RUNS) $(LPM_KNOWN)

.PHONY: dv-test dv-test-sim dv-test-verilator dv-summary $(LPM_RC_FILES)

test-runs-lpm: $(LPM_RC_FILES)
	@mkdir -p $(LPM_DV_OUT)
	@printf '%s\n' $(LPM_SELECTED) $(LPM_UNIT_SELECTED) > $(LPM_DV_OUT)/tests.txt

# The RTL of the macro build, with the macro models, through static_group
test-checks-lpm: $(addprefix macro-test-,$(LPM_BUILDS))

test-lpm: test-runs-lpm test-checks-lpm
	@python3 $(DV_SUMMARY) $(test_summary_lpm)

# The runs and their summary alone, in one simulator or both
dv-test: test-runs-lpm
	@python3 $(DV_SUMMARY) $(test_summary_lpm)

dv-test-sim:
	@$(MAKE) --no-print-directory dv-test DV_SIMULATORS=sim

dv-test-verilator:
	@$(MAKE) --no-print-directory dv-test DV_SIMULATORS=verilator

dv-summary:
	@mkdir -p $(LPM_DV_OUT)
	@printf '%s\n' $(LPM_SELECTED) $(LPM_UNIT_SELECTED) > $(LPM_DV_OUT)/tests.txt
	@python3 $(DV_SUMMARY) $(test_summary_lpm)

# ----------------------------------------------------------------------------
# Group exhaustion at the full 65,536 groups, outside CI for its length
# ----------------------------------------------------------------------------
LPM_LONG_TESTS := single:update_exhaustion_full:150:sim
$(foreach test,$(LPM_LONG_TESTS),$(eval $(call lpm_run_rule,$(test))))

.PHONY: exhaustion-full
exhaustion-full: check-sim-single-update_exhaustion_full-150
