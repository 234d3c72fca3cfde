# Tool entry points used by the Makefile
SIM := tools/sim.sh
ELAB := tools/elab.sh
SYNTH := tools/synth.sh
