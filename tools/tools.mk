# Command lines of the simulator, synthesis, the router and the equivalence checker.
# The Makefile reaches these tools only through the names below.

# Simulator: compiles and runs in one call, exits 1 on $error or a failed assertion
SIM := poppy sim
SIM_TOP := --top
SIM_SEED := --seed
SIM_DEFINE := +define+
SIM_LINT := --lint-only

# Design rules and synthesis
ELAB_CHECK := tools/elab.sh
SYNTH := tools/synth.sh

# Place and route of one unit: gatesyn, then the OpenROAD flow with laypnr
PNR := tools/pnr.sh

# Versions for tools/README.rst
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# Random start: every flop and memory of the build top starts from values drawn
# from the seed, so nothing may rely on an initial value
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Gate level: synthesis with the stages for the proof, the equivalence check, and
# netlists simulated with the cell models' timing left out
GATE_SYNTH := tools/gate_synth.sh
GATE_EQUIV := tools/eqcheck.sh
SIM_GATE := -nospecify
# Stages of each unit's synthesis in the layout flow's results (SYNTH_GATESYN_STAGES)
GATE_LAYOUT_STAGES := 1_2_stages
