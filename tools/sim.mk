# ============================================================================
# sim.mk
# Simulator command line for the testbenches
# ============================================================================

# Compile and run in one step; exits non-zero on $error or a failed assertion
SIM_RUN       = poppy sim
SIM_TOP       = --top
SIM_SEED      = --seed

# Two-state run from random initial register values: $(call sim_random_init,SEED,MODULE)
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# Every tool that the flow calls must be on the path
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
