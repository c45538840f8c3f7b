# ============================================================================
# coverage.mk
# Line, branch and cover-point coverage of Aksu-ECMP
# ============================================================================

ECMP_COV_OUT     := $(ECMP_OUT)/cov
ECMP_COV_LIMIT   := 90
ECMP_COV_TIMEOUT ?= 600
ECMP_COV_REPORT  := $(AKS_ROOT)/dv/common/coverage_report.py
ECMP_COV_WAIVERS := $(AKS_ROOT)/dv/ecmp/coverage_waivers
ECMP_COV_LIST    := $(AKS_ROOT)/dv/ecmp/cover/cover.f
ECMP_COV_POINTS  := $(wildcard $(AKS_ROOT)/dv/ecmp/cover/aks_cov_ecmp_*.sv)

# ----------------------------------------------------------------------------
# Runs: build:test:seed
# ----------------------------------------------------------------------------
# All at the shipped size, so one model serves every run. Each cover point is
# hit by a directed or reset test of its own, so the figures do not rest on
# the random seed, and register_access reaches the register decode.
ECMP_COV_TESTS := \
  ecmp:random_traffic:13 \
  ecmp:reset_traffic:1 \
  ecmp:reset_commands:1 \
  ecmp:reset_first_cycle:1 \
  ecmp:region_switch:1 \
  ecmp:idle_spacing:1 \
  ecmp:activity_clear_offsets:1 \
  ecmp:field_enables:1 \
  ecmp:fragments:1 \
  ecmp:invalid_entries:1 \
  ecmp:cmd_fifo_full:1 \
  ecmp:status_fifo_full:1 \
  ecmp:bad_commands:1 \
  ecmp:update_wait_limits:1 \
  ecmp:register_access:1

ecmp_cov_stem = $(call dv_field,1,$(1))-$(call dv_field,2,$(1))-$(call dv_field,3,$(1))

# ----------------------------------------------------------------------------
# Models, one per build
# ----------------------------------------------------------------------------
# Only the per-cycle code is optimized. At -O1 it builds in about half as
# long again as at -O0, and random_traffic then runs five times faster.
ECMP_COV_FLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
                  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user --prefix Vcov
ECMP_COV_CXX   := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

ECMP_COV_MODELS  := $(sort $(foreach run,$(ECMP_COV_TESTS),$(call dv_field,1,$(run))))
ECMP_COV_SOURCES := $(ECMP_SOURCES) $(ECMP_COV_POINTS) $(ECMP_COV_LIST)

$(ECMP_COV_OUT)/model/%/Vcov.mk: $(ECMP_COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage model $*"
	@verilator $(ECMP_COV_FLAGS) --top-module aks_ecmp_tb -f $(ECMP_RTL) -f $(ECMP_TB) \
	  -f $(ECMP_COV_LIST) $(call ecmp_define,$*) -Mdir $(@D) -o cov_model \
	  > $(@D)/verilate.log 2>&1 || (tail -20 $(@D)/verilate.log; exit 1)

.SECONDARY: $(foreach model,$(ECMP_COV_MODELS),$(ECMP_COV_OUT)/model/$(model)/Vcov.mk)

$(ECMP_COV_OUT)/model/%/cov_model: $(ECMP_COV_OUT)/model/%/Vcov.mk
	+@$(MAKE) -s -C $(@D) -f Vcov.mk $(ECMP_COV_CXX) cov_model > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run records its exit status, and the report step judges every run
define ecmp_cov_run_rule
$(ECMP_COV_OUT)/run/$(call ecmp_cov_stem,$(1)).rc: $(ECMP_COV_OUT)/model/$(call dv_field,1,$(1))/cov_model
	@rm -rf $(ECMP_COV_OUT)/run/$(call ecmp_cov_stem,$(1))
	@mkdir -p $(ECMP_COV_OUT)/run/$(call ecmp_cov_stem,$(1))
	@echo "coverage run $(call ecmp_cov_stem,$(1))"
	@cd $(ECMP_COV_OUT)/run/$(call ecmp_cov_stem,$(1)) && timeout $(ECMP_COV_TIMEOUT) \
	  $(abspath $(ECMP_COV_OUT))/model/$(call dv_field,1,$(1))/cov_model \
	  +verilator+seed+$(call dv_field,3,$(1)) +TEST=$(call dv_field,2,$(1)) \
	  +verilator+coverage+file+coverage.dat > log 2>&1; \
	  echo $$$$? > $(abspath $(ECMP_COV_OUT))/run/$(call ecmp_cov_stem,$(1)).rc
endef

$(foreach run,$(ECMP_COV_TESTS),$(eval $(call ecmp_cov_run_rule,$(run))))

ECMP_COV_RC := $(foreach run,$(ECMP_COV_TESTS),$(ECMP_COV_OUT)/run/$(call ecmp_cov_stem,$(run)).rc)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# A run that fails, or ends without "TEST PASSED" or without coverage, fails
# the target, as do the figures and the cover points
coverage-ecmp: $(ECMP_COV_RC)
	@failed=0; for rc in $(ECMP_COV_RC); do \
	  run=$${rc%.rc}; \
	  if [ "$$(cat $$rc)" != 0 ] || ! grep -q '^TEST PASSED' $$run/log || \
	     [ ! -s $$run/coverage.dat ]; then \
	    echo "FAIL run $$(basename $$run)"; failed=1; fi; \
	done; \
	rm -f $(ECMP_COV_OUT)/merged.dat $(ECMP_COV_OUT)/report.txt; \
	verilator_coverage --write $(ECMP_COV_OUT)/merged.dat $(ECMP_COV_RC:.rc=/coverage.dat) || failed=1; \
	rm -rf $(ECMP_COV_OUT)/annotated; \
	verilator_coverage --annotate $(ECMP_COV_OUT)/annotated --annotate-min 1 \
	  $(ECMP_COV_OUT)/merged.dat > /dev/null || failed=1; \
	python3 $(ECMP_COV_REPORT) --data $(ECMP_COV_OUT)/merged.dat \
	  --rtl $(AKS_ROOT)/rtl/common $(AKS_ROOT)/rtl/ecmp --files $(ECMP_RTL) \
	  --waivers $(ECMP_COV_WAIVERS) --cover $(ECMP_COV_POINTS) --limit $(ECMP_COV_LIMIT) \
	  --out $(ECMP_COV_OUT)/report.txt || failed=1; \
	exit $$failed
