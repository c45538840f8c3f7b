# ============================================================================
# coverage.mk
# Line, branch and cover-point coverage of the Aksu-ACL RTL
# ============================================================================

ACL_COV_OUT     := $(ACL_OUT)/cov
COV_LIMIT       ?= 90
COV_TIMEOUT     ?= 600
COV_REPORT      ?= $(AKS_ROOT)/dv/common/coverage_report.py
ACL_COV_WAIVERS := $(AKS_ROOT)/dv/acl/coverage_waivers
ACL_COV_POINTS  := $(wildcard $(AKS_ROOT)/dv/acl/cover/aks_cov_acl_*.sv)

# ----------------------------------------------------------------------------
# Runs: model:test:seed
# ----------------------------------------------------------------------------
# A model is named like a test build. These are the fewest runs that hit
# every cover point. Only reset_in_clear resets the block in the counter
# clear. cmd_fifo_full, read_clear_offsets and counter_spacing issue a
# read-and-clear between two hits on one entry.
ACL_COV_TESTS := \
  acl512:all_match:1 \
  acl512:random_rules:14 \
  acl512:cmd_fifo_full:1 \
  acl512:reset_in_clear:1

acl_cov_stem = $(call dv_field,1,$(1))-$(call dv_field,2,$(1))-$(call dv_field,3,$(1))

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
ACL_COV_FLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user --prefix Vcov
ACL_COV_CXX   := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

ACL_COV_MODELS := $(sort $(foreach test,$(ACL_COV_TESTS),$(call dv_field,1,$(test))))

ACL_COV_SOURCES := $(ACL_SOURCES) $(ACL_COV_POINTS) $(AKS_ROOT)/dv/acl/cover/cover.f

$(ACL_COV_OUT)/model/%/Vcov.mk: $(ACL_COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage model $*"
	@verilator $(ACL_COV_FLAGS) --top-module aks_acl_tb -f $(ACL_RTL) -f $(ACL_TB) \
	  -f $(AKS_ROOT)/dv/acl/cover/cover.f $(call acl_define,$*) -Mdir $(@D) -o cov_model \
	  > $(@D)/verilate.log 2>&1 || (tail -20 $(@D)/verilate.log; exit 1)

# Keep the generated makefiles, so that an unchanged model is not rebuilt
.SECONDARY: $(foreach model,$(ACL_COV_MODELS),$(ACL_COV_OUT)/model/$(model)/Vcov.mk)

$(ACL_COV_OUT)/model/%/cov_model: $(ACL_COV_OUT)/model/%/Vcov.mk
	+@$(MAKE) -s -C $(@D) -f Vcov.mk $(ACL_COV_CXX) cov_model > $(@D)/build.log 2>&1 || \
	  (tail -20 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A run records its exit status; the report step checks every run.
define acl_cov_run_rule
$(ACL_COV_OUT)/run/$(call acl_cov_stem,$(1)).rc: $(ACL_COV_OUT)/model/$(call dv_field,1,$(1))/cov_model
	@rm -rf $(ACL_COV_OUT)/run/$(call acl_cov_stem,$(1)) && mkdir -p $(ACL_COV_OUT)/run/$(call acl_cov_stem,$(1))
	@echo "coverage run $(call acl_cov_stem,$(1))"
	@cd $(ACL_COV_OUT)/run/$(call acl_cov_stem,$(1)) && timeout $(COV_TIMEOUT) \
	  $(abspath $(ACL_COV_OUT))/model/$(call dv_field,1,$(1))/cov_model \
	  +verilator+seed+$(call dv_field,3,$(1)) +TEST=$(call dv_field,2,$(1)) \
	  +verilator+coverage+file+coverage.dat > log 2>&1; \
	  echo $$$$? > $(abspath $(ACL_COV_OUT))/run/$(call acl_cov_stem,$(1)).rc
endef

$(foreach test,$(ACL_COV_TESTS),$(eval $(call acl_cov_run_rule,$(test))))

ACL_COV_RC := $(foreach test,$(ACL_COV_TESTS),$(ACL_COV_OUT)/run/$(call acl_cov_stem,$(test)).rc)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# A run that fails, or ends without "TEST PASSED" or coverage, fails the target
coverage-acl: $(ACL_COV_RC)
	@failed=0; for rc in $(ACL_COV_RC); do \
	  run=$${rc%.rc}; \
	  if [ "$$(cat $$rc)" != 0 ] || ! grep -q '^TEST PASSED' $$run/log || \
	     [ ! -s $$run/coverage.dat ]; then \
	    echo "FAIL run $$(basename $$run)"; failed=1; fi; \
	done; \
	rm -f $(ACL_COV_OUT)/merged.dat $(ACL_COV_OUT)/report.txt; \
	verilator_coverage --write $(ACL_COV_OUT)/merged.dat $(ACL_COV_RC:.rc=/coverage.dat) || failed=1; \
	rm -rf $(ACL_COV_OUT)/annotated; \
	verilator_coverage --annotate $(ACL_COV_OUT)/annotated --annotate-min 1 $(ACL_COV_OUT)/merged.dat \
	  > /dev/null || failed=1; \
	python3 $(COV_REPORT) --data $(ACL_COV_OUT)/merged.dat --rtl $(AKS_ROOT)/rtl/common $(AKS_ROOT)/rtl/acl \
	  --files $(ACL_RTL) --waivers $(ACL_COV_WAIVERS) --cover $(ACL_COV_POINTS) --limit $(COV_LIMIT) \
	  --out $(ACL_COV_OUT)/report.txt || failed=1; \
	exit $$failed
