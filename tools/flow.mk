# Tool commands for the make targets. Only this folder names the tools.

SIM_THREADS ?= 1

# Simulator: compile and run in one call. Arguments follow: file lists, top, seed, plusargs.
SIM_RUN = poppy sim --threads $(SIM_THREADS)
SIM_TOP = --top
SIM_SEED = --seed
SIM_RANDOM_START = --two-state=random:$(SEED) --two-state-module gr_core

# Synthesis lint: the whole design read, latches, loops, undriven and multiply driven nets refused.
ELAB_RUN = gatesyn lint --rules chip --no-latches
ELAB_TOP = --top

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis: one unit a run, by the script in this folder. syn/run_synth.py adds the unit's words.
SYNTH_THREADS ?= 2
SYNTH_RUN = gatesyn --run-record {out}/record.json tools/gr_synth.tcl
