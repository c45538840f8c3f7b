# ============================================================================
# lpm.mk
# Builds and checks of Aksu-LPM
# ============================================================================

LPM_OUT := $(BUILD)/lpm

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
LPM_BUILDS := single vrf
BUILDS     += $(LPM_BUILDS)

SIGNOFF_BUILDS += $(LPM_BUILDS)

build_block_single := lpm
build_top_single   := aks_lpm_single
build_files_single := rtl/lpm/aks_lpm_single.f
build_sdc_single   := syn/aks_lpm.sdc

build_block_vrf := lpm
build_top_vrf   := aks_lpm_vrf
build_files_vrf := rtl/lpm/aks_lpm_vrf.f
build_sdc_vrf   := syn/aks_lpm.sdc

lint_waivers_lpm := rtl/lpm/lint/waivers.vlt

# ----------------------------------------------------------------------------
# Tests, gate-level runs, coverage and proofs
# ----------------------------------------------------------------------------
include dv/lpm/dv.mk
include dv/lpm/gls/gls.mk
include dv/lpm/coverage.mk
include dv/lpm/formal/formal.mk

lint-lpm: $(addprefix lint-,$(LPM_BUILDS))
elab-lpm: $(addprefix elab-,$(LPM_BUILDS))

# ----------------------------------------------------------------------------
# Mutants, each on a copy of the RTL against its test
# ----------------------------------------------------------------------------
mutants-lpm:
	BUILD=$(BUILD) bash dv/common/mutants.sh lpm \
	  "$(foreach build,$(LPM_BUILDS),$(build_top_$(build)):$(build_files_$(build)))"

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------
.PHONY: model
model:
	sh dv/lpm/murphi/run.sh $(LPM_OUT)/murphi
