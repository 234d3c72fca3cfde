# Tool entry points used by the Makefile
SIM := tools/sim.sh
ELAB := tools/elab.sh
ELAB_REFUSED := tools/elab_refused.sh
SYNTH := tools/synth.sh
PNR_FLOW := tools/pnr.sh
EQUIV := tools/eqcheck.sh
# gate-level runs: cell models without their timing
GL_SIM_ARGS := -nospecify
