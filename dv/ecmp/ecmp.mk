# ============================================================================
# ecmp.mk
# Builds and checks of Aksu-ECMP
# ============================================================================

ECMP_OUT := $(BUILD)/ecmp

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The shipped build, 1,024 groups and 8,192 buckets. Its lint-ecmp and
# elab-ecmp are the block's lint and elaboration targets.
ECMP_BUILDS := ecmp
BUILDS      += $(ECMP_BUILDS)

SIGNOFF_BUILDS += $(ECMP_BUILDS)

build_block_ecmp := ecmp
build_top_ecmp   := aks_ecmp
build_files_ecmp := rtl/ecmp/aks_ecmp.f
build_sdc_ecmp   := syn/aks_ecmp.sdc

lint_waivers_ecmp := rtl/ecmp/lint/waivers.vlt

# ----------------------------------------------------------------------------
# Tests and gate-level runs
# ----------------------------------------------------------------------------
include dv/ecmp/dv.mk
include dv/ecmp/coverage.mk
include dv/ecmp/gls/gls.mk
include dv/ecmp/formal/formal.mk

# ----------------------------------------------------------------------------
# Mutants, each on a copy of the RTL against its test
# ----------------------------------------------------------------------------
mutants-ecmp:
	BUILD=$(BUILD) bash dv/common/mutants.sh ecmp \
	  "$(foreach build,$(ECMP_BUILDS),$(build_top_$(build)):$(build_files_$(build)))"
