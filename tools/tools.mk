# Team tool commands, included by the Makefile

# Simulator for make test SIM=poppy; four-state, so every register starts at X
SIM_CMD_poppy = poppy sim --build-threads 2 --cache {work}/cache {files} --top {top} --seed {seed} {plusargs}
SIM_JOBS_poppy = 1

# Design rule check of one elaborated top ($$top) from a file list ($$files); the
# macro models are trusted cells, not judged
ELAB_CMD = gatesyn lint --top "$$top" --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) -f "$$files"

# Synthesis of the large build at the slow corner
SYNTH_CMD = tools/synth.sh

# Layout, equivalence and netlist runs of the small build and the large build's units
PNR_CMD = tools/pnr.sh
