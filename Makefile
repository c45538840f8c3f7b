# ============================================================================
# Makefile
# Lint, tests, elaboration, synthesis and layout of the Aksu blocks
# ============================================================================

AKS_ROOT := $(CURDIR)
export AKS_ROOT

BUILD  ?= build
JOBS   ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
# Each block's makefile, dv/<block>/<block>.mk, adds its builds to BUILDS and
# defines the block's targets lint-<block>, test-runs-<block>,
# test-checks-<block>, elab-<block>, coverage-<block>, formal-<block> and
# mutants-<block>, and test_summary_<block> for the joint test summary. Each
# build names its block, top, file list and constraints:
# build_block_<build>, build_top_<build>, build_files_<build> and
# build_sdc_<build>. Build names are unique across blocks.
BLOCKS := lpm acl ecmp

# Blocks whose coverage, proofs and mutants have joined CI
COVERAGE_BLOCKS := lpm acl ecmp
FORMAL_BLOCKS   := lpm acl ecmp
MUTANT_BLOCKS   := lpm acl ecmp
BUILDS :=

# Builds whose layout, equivalence checks and gate-level runs are set up
SIGNOFF_BUILDS :=

include tools/sim.mk
include dv/common/dv.mk
include $(foreach block,$(BLOCKS),dv/$(block)/$(block).mk)

.PHONY: all ci lint test elab coverage formal mutants clean
.PHONY: $(foreach target,lint test test-runs test-checks elab coverage formal mutants, \
          $(addprefix $(target)-,$(BLOCKS)))
all: ci
ci: lint test elab coverage formal mutants

lint: $(addprefix lint-,$(BLOCKS))
elab: $(addprefix elab-,$(BLOCKS))
coverage: $(addprefix coverage-,$(COVERAGE_BLOCKS))
formal: $(addprefix formal-,$(FORMAL_BLOCKS))
mutants: $(addprefix mutants-,$(MUTANT_BLOCKS))

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ----------------------------------------------------------------------------
# Waivers of rtl/common apply to every block, and each block adds its own.
# The rule names every build, because a build that has its block's name
# (ecmp) is a phony target, which make never matches to a plain pattern rule.
LINT_WAIVERS := rtl/common/lint/waivers.vlt

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module $(build_top_$*) $(LINT_WAIVERS) \
	  $(lint_waivers_$(build_block_$*)) -f $(build_files_$*)
	slang --quiet --top $(build_top_$*) -f $(build_files_$*)

# ----------------------------------------------------------------------------
# Tests of every block, with one summary
# ----------------------------------------------------------------------------
# A block's runs never stop make; the summary prints one line per run of every
# block and the final line "N passed, N failed". Checks that stand alone, such
# as the macro build's test, fail on their own.
.PHONY: test-summary
test: test-summary $(addprefix test-checks-,$(BLOCKS))

test-summary: $(addprefix test-runs-,$(BLOCKS))
	@python3 $(DV_SUMMARY) $(foreach block,$(BLOCKS),$(test_summary_$(block)))

# ----------------------------------------------------------------------------
# Synthesis, layout and sign-off of every build
# ----------------------------------------------------------------------------
include tools/synth.mk
include tools/layout.mk
include tools/signoff.mk

# Release sign-off, outside CI: layout, equivalence of the routed netlists,
# and each block's tests of its synthesized netlists (gate-test, gate-reset)
.PHONY: pnr
pnr: layout equiv-routed gate-test gate-reset

clean:
	rm -rf $(BUILD)
