# ============================================================================
# Makefile
# Lint, tests, elaboration, synthesis, layout and models of Aksu-LPM
# ============================================================================

AKS_ROOT := $(CURDIR)
export AKS_ROOT

BUILD  ?= build
BUILDS := single vrf
JOBS   ?= $(shell nproc)

.PHONY: all ci lint test elab synth pnr model mutants exhaustion-full clean
all: ci
ci: lint test elab coverage formal mutants

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ----------------------------------------------------------------------------
LINT_WAIVERS := rtl/lint/waivers.vlt

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module aks_lpm_$* $(LINT_WAIVERS) -f rtl/aks_lpm_$*.f
	slang --quiet --top aks_lpm_$* -f rtl/aks_lpm_$*.f

# ----------------------------------------------------------------------------
# Simulator, tests, synthesis and elaboration
# ----------------------------------------------------------------------------
include tools/sim.mk
include tools/synth.mk
include tools/layout.mk
include tools/signoff.mk
include dv/dv.mk
include dv/gls/gls.mk
include dv/coverage.mk
include dv/formal/formal.mk

# ----------------------------------------------------------------------------
# Unit testbenches, reported with the top-level tests
# ----------------------------------------------------------------------------
# build:test:seed:simulator; the build names the stream count of the unit
UNIT_TESTS := \
  single:unit_cpl_buf:1:sim \
  vrf:unit_cpl_buf:2:sim \
  single:unit_range_write:1:sim

unit_files_unit_cpl_buf     := dv/unit/cpl_buf/files.f
unit_top_unit_cpl_buf       := tb_aks_cpl_buf
unit_files_unit_range_write := dv/unit/range_write/files.f
unit_top_unit_range_write   := tb_aks_range_write
unit_define_single          := +define+AKS_TB_STREAM_COUNT=1
unit_define_vrf             := +define+AKS_TB_STREAM_COUNT=2

define unit_run_rule
$(DV_RUNS)/$(call dv_stem,$(1)).rc:
	@mkdir -p $(DV_RUNS)/$(call dv_stem,$(1))
	@echo "test $(call dv_stem,$(1))"
	@cd $(DV_RUNS)/$(call dv_stem,$(1)) && timeout $(DV_TIMEOUT) \
	  $(SIM_RUN) -f $(AKS_ROOT)/rtl/aks_lpm_single.f -f $(AKS_ROOT)/$(unit_files_$(call dv_field,2,$(1))) \
	  $(unit_define_$(call dv_field,1,$(1))) $(SIM_TOP) $(unit_top_$(call dv_field,2,$(1))) \
	  $(SIM_SEED) $(call dv_field,3,$(1)) > $(abspath $(DV_RUNS))/$(call dv_stem,$(1)).log 2>&1; \
	  echo $$$$? > $(abspath $(DV_RUNS))/$(call dv_stem,$(1)).rc
endef

$(foreach test,$(UNIT_TESTS),$(eval $(call unit_run_rule,$(test))))

UNIT_RC_FILES := $(foreach test,$(UNIT_TESTS),$(DV_RUNS)/$(call dv_stem,$(test)).rc)
DV_TESTS      += $(UNIT_TESTS)
.PHONY: $(UNIT_RC_FILES)
dv-test: $(UNIT_RC_FILES)

# The RTL of the macro build, with the macro models, through static_group
test: macro-test

# ----------------------------------------------------------------------------
# Group exhaustion at the full 65,536 groups, outside CI for its length
# ----------------------------------------------------------------------------
DV_LONG_TESTS := single:update_exhaustion_full:150:sim
$(foreach test,$(DV_LONG_TESTS),$(eval $(call dv_run_rule,$(test))))

exhaustion-full: check-sim-single-update_exhaustion_full-150

# ----------------------------------------------------------------------------
# One test that fails make when it fails, for the mutants
# ----------------------------------------------------------------------------
check-%: $(DV_RUNS)/%.rc
	@rc=$$(cat $<); test "$$rc" = 0 && grep -q "TEST PASSED" $(DV_RUNS)/$*.log || \
	  { echo "$* failed with status $$rc"; exit 1; }

mutants:
	BUILD=$(BUILD) bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Release sign-off of both tops, outside CI
# ----------------------------------------------------------------------------
# Layout, equivalence of the routed netlists, and the synthesized netlists in
# the simulator: one top-level test, and reset from X
pnr: layout equiv-routed gate-test gate-reset

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------
model:
	sh dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
