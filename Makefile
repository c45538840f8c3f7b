# ============================================================================
# Makefile
# Lint, tests, elaboration, synthesis and models of Aksu-LPM
# ============================================================================

AKS_ROOT := $(CURDIR)
export AKS_ROOT

BUILD  ?= build
BUILDS := single vrf
JOBS   ?= $(shell nproc)

.PHONY: all ci lint test elab synth model clean
all: ci
ci: lint test elab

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
include dv/dv.mk

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------
model:
	sh dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
