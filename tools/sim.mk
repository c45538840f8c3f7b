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
