# ============================================================================
# coverage.mk
# Line, branch and cover-point coverage of the Aksu-LPM RTL
# ============================================================================

LPM_COV_OUT     := $(LPM_OUT)/cov
COV_LIMIT       ?= 90
COV_TIMEOUT     ?= 600
COV_REPORT      := $(AKS_ROOT)/dv/common/coverage_report.py
LPM_COV_WAIVERS := $(AKS_ROOT)/dv/lpm/coverage_waivers
LPM_COV_POINTS  := $(wildcard $(AKS_ROOT)/dv/lpm/cover/aks_cov_*.sv)

# ----------------------------------------------------------------------------
# Runs: model:test:seed
# ----------------------------------------------------------------------------
# "exhaust" is the single build with 16 groups; "unit" is the completion
# buffer's own testbench, which takes no test name.
LPM_COV_TESTS := \
  single:update_model_m1:124 \
  single:update_model_m5:127 \
  single:update_model_ce1:128 \
  single:update_model_m4:126 \
  single:update_model_u1:120 \
  single:update_group_read_error:105 \
  single:update_bad_commands:115 \
  single:update_publish_error:108 \
  single:update_id_exhaustion:110 \
  single:update_default_route:101 \
  single:update_reset:113 \
  single:update_fifo_full:114 \
  single:update_access_errors:112 \
  single:update_visit_full:136 \
  single:update_bound_fill:152 \
  single:update_bound_reads:153 \
  single:slverr_first:4 \
  single:static_direct:1 \
  vrf:update_model_m1:224 \
  vrf:slverr_group:26 \
  vrf:backpressure:24 \
  vrf:update_quarantine_full:237 \
  exhaust:update_exhaustion:104 \
  unit:cpl_buf:1

lpm_cov_stem = $(call dv_field,1,$(1))-$(call dv_field,2,$(1))-$(call dv_field,3,$(1))

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
# The C++ is compiled without optimization: it builds about three times
# faster, and the chosen runs are short enough that the slower model costs
# less than it saves.
LPM_COV_FLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user --prefix Vcov
LPM_COV_CXX   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

LPM_COV_MODELS := single vrf exhaust unit

LPM_COV_TOP_single  := aks_tb
LPM_COV_TOP_vrf     := aks_tb
LPM_COV_TOP_exhaust := aks_tb
LPM_COV_TOP_unit    := tb_aks_cpl_buf

LPM_COV_ARGS_single  := -f $(AKS_ROOT)/rtl/lpm/aks_lpm_single.f -f $(LPM_TB) \
                        -f $(AKS_ROOT)/dv/lpm/cover/cover.f
LPM_COV_ARGS_vrf     := -f $(AKS_ROOT)/rtl/lpm/aks_lpm_vrf.f -f $(LPM_TB) \
                        -f $(AKS_ROOT)/dv/lpm/cover/cover.f +define+AKS_TB_VRF
LPM_COV_ARGS_exhaust := $(LPM_COV_ARGS_single) +define+AKS_TB_GROUP_COUNT=16
LPM_COV_ARGS_unit    := -f $(AKS_ROOT)/rtl/lpm/aks_lpm_single.f -f $(AKS_ROOT)/dv/lpm/unit/cpl_buf/files.f

LPM_COV_SOURCES := $(LPM_SOURCES) $(wildcard $(AKS_ROOT)/dv/lpm/unit/cpl_buf/*) \
                   $(LPM_COV_POINTS) $(AKS_ROOT)/dv/lpm/cover/cover.f

$(LPM_COV_OUT)/model/%/Vcov.mk: $(LPM_COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage model $*"
	@verilator $(LPM_COV_FLAGS) --top-module $(LPM_COV_TOP_$*) $(LPM_COV_ARGS_$*) -Mdir $(@D) -o cov_model \
	  > $(@D)/verilate.log 2>&1 || (tail -20 $(@D)/verilate.log; exit 1)

# Keep the generated makefiles, so that an unchanged model is not rebuilt
.SECONDARY: $(foreach model,$(LPM_COV_MODELS),$(LPM_COV_OUT)/model/$(model)/Vcov.mk)

$(LPM_COV_OUT)/model/%/cov_model: $(LPM_COV_OUT)/model/%/Vcov.mk
	+@$(MAKE) -s -C $(@D) -f Vcov.mk $(LPM_COV_CXX) cov_model > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run records its exit status; the report step checks every run.
define lpm_cov_run_rule
$(LPM_COV_OUT)/run/$(call lpm_cov_stem,$(1)).rc: $(LPM_COV_OUT)/model/$(call dv_field,1,$(1))/cov_model
	@rm -rf $(LPM_COV_OUT)/run/$(call lpm_cov_stem,$(1)) && mkdir -p $(LPM_COV_OUT)/run/$(call lpm_cov_stem,$(1))
	@echo "coverage run $(call lpm_cov_stem,$(1))"
	@cd $(LPM_COV_OUT)/run/$(call lpm_cov_stem,$(1)) && timeout $(COV_TIMEOUT) \
	  $(abspath $(LPM_COV_OUT))/model/$(call dv_field,1,$(1))/cov_model \
	  +verilator+seed+$(call dv_field,3,$(1)) +TEST=$(call dv_field,2,$(1)) +CASES=$(DV_CASES) \
	  +verilator+coverage+file+coverage.dat > log 2>&1; \
	  echo $$$$? > $(abspath $(LPM_COV_OUT))/run/$(call lpm_cov_stem,$(1)).rc
endef

$(foreach test,$(LPM_COV_TESTS),$(eval $(call lpm_cov_run_rule,$(test))))

LPM_COV_RC := $(foreach test,$(LPM_COV_TESTS),$(LPM_COV_OUT)/run/$(call lpm_cov_stem,$(test)).rc)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# A top-level test passes with "TEST PASSED", the unit testbench with
# "0 failed"; a run that fails or leaves no coverage fails the target.
coverage-lpm: $(LPM_COV_RC)
	@failed=0; for rc in $(LPM_COV_RC); do \
	  run=$${rc%.rc}; \
	  if [ "$$(cat $$rc)" != 0 ] || ! grep -qE '^TEST PASSED|^[0-9]+ passed, 0 failed' $$run/log || \
	     [ ! -s $$run/coverage.dat ]; then \
	    echo "FAIL run $$(basename $$run)"; failed=1; fi; \
	done; \
	rm -f $(LPM_COV_OUT)/merged.dat $(LPM_COV_OUT)/report.txt; \
	verilator_coverage --write $(LPM_COV_OUT)/merged.dat $(LPM_COV_RC:.rc=/coverage.dat) || failed=1; \
	rm -rf $(LPM_COV_OUT)/annotated; \
	verilator_coverage --annotate $(LPM_COV_OUT)/annotated --annotate-min 1 $(LPM_COV_OUT)/merged.dat \
	  > /dev/null || failed=1; \
	python3 $(COV_REPORT) --data $(LPM_COV_OUT)/merged.dat --rtl $(AKS_ROOT)/rtl/common $(AKS_ROOT)/rtl/lpm \
	  --files $(AKS_ROOT)/rtl/lpm/aks_lpm_single.f $(AKS_ROOT)/rtl/lpm/aks_lpm_vrf.f \
	  --waivers $(LPM_COV_WAIVERS) --cover $(LPM_COV_POINTS) --limit $(COV_LIMIT) \
	  --out $(LPM_COV_OUT)/report.txt || failed=1; \
	exit $$failed
