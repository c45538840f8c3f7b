# ============================================================================
# acl.mk
# Builds and checks of Aksu-ACL
# ============================================================================

ACL_OUT := $(BUILD)/acl

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The shipped build, 512 entries in four banks
ACL_BUILDS := acl512
BUILDS     += $(ACL_BUILDS)

SIGNOFF_BUILDS += $(ACL_BUILDS)

build_block_acl512 := acl
build_top_acl512   := aks_acl
build_files_acl512 := rtl/acl/aks_acl.f
build_sdc_acl512   := syn/aks_acl.sdc

lint-acl: $(addprefix lint-,$(ACL_BUILDS))
elab-acl: $(addprefix elab-,$(ACL_BUILDS))

# ----------------------------------------------------------------------------
# Tests, gate-level runs, coverage and proofs
# ----------------------------------------------------------------------------
include dv/acl/dv.mk
include dv/acl/gls/gls.mk
include dv/acl/coverage.mk
include dv/acl/formal/formal.mk

# ----------------------------------------------------------------------------
# Mutants, each on a copy of the RTL against its test
# ----------------------------------------------------------------------------
mutants-acl:
	BUILD=$(BUILD) bash dv/common/mutants.sh acl \
	  "$(foreach build,$(ACL_BUILDS),$(build_top_$(build)):$(build_files_$(build)))"
