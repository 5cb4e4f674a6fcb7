# Commands of the team's proprietary tools, kept apart from the rest of the build

# Simulator: four-state, assertions on, exits non-zero on $error or a failed assertion
SIM_RUN := poppy sim

# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net.
# The clock gate wrapper holds the only intended latch, so it is read as a black box.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --blackbox lnc_clock_gate -F $(2)

# Build check without a run, used to tell a mutant that does not build from one that is killed
SIM_BUILD := poppy sim --lint-only

# The proprietary tools the checks call
TOOL_COMMANDS := poppy gatesyn
