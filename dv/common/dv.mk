# ============================================================================
# dv.mk
# Test settings and helpers shared by the blocks
# ============================================================================

DV_COMMON    := $(AKS_ROOT)/dv/common
DV_CASES     := $(AKS_ROOT)/dv/tests/cases
DV_SUMMARY   := $(DV_COMMON)/summary.py
DV_TIMEOUT   ?= 1200
DV_LOG_LIMIT ?= 200000

# DV_SIMULATORS picks the simulators whose runs are made. "sim" is the
# simulator of tools/sim.mk, which compiles and runs in one step. "verilator"
# runs a model built once per build.
DV_SIMULATORS ?= sim verilator

DV_VERILATOR_FLAGS := --binary --assert --timing --x-initial unique --x-assign unique \
                      -Wno-fatal -Wno-lint -Wno-style --build-jobs 2

# ----------------------------------------------------------------------------
# Runs: build:test:seed:simulator
# ----------------------------------------------------------------------------
# A run's files are <runs>/<stem>.rc and <stem>.log, which the summary reads
dv_field = $(word $(1),$(subst :, ,$(2)))
dv_stem  = $(call dv_field,4,$(1))-$(call dv_field,1,$(1))-$(call dv_field,2,$(1))-$(call dv_field,3,$(1))

# check-<stem> fails make when the run fails: $(call dv_check_rule,RUNS,STEM)
# inside a rule template that is passed to eval
define dv_check_rule
.PHONY: check-$(2)
check-$(2): $(1)/$(2).rc
	@rc=$$$$(cat $$<); test "$$$$rc" = 0 && grep -q "TEST PASSED" $(1)/$(2).log || \
	  { echo "$(2) failed with status $$$$rc"; exit 1; }
endef

# Gate-level and macro-build runs of every block
include dv/common/gls/gls.mk
