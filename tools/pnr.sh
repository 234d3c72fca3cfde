#!/usr/bin/env bash
# Place and route of a synthesized netlist: pnr.sh NETLIST OUT_DIR [CONFIG.mk] [FLOW_VARIABLE=VALUE ..]
set -euo pipefail
netlist=$(realpath "$1")
out=$(realpath -m "$2")
shift 2
root=$(pwd)
config=$root/syn/config.mk
if [[ $# -gt 0 && $1 == *.mk ]]; then
  config=$(realpath "$1")
  shift
fi
flow=${FLOW_HOME:?FLOW_HOME must name the flow folder}
router=$(command -v laypnr) || { echo "pnr: laypnr not found"; exit 1; }

# The netlist is named after its top, whose constraints lie beside the
# flow settings.
top=$(basename "$netlist" .v)
results=$out/results/asap7/$top/base
reports=$out/reports/asap7/$top/base

# Make is told below that the netlist is old, so it would keep the stages of
# an earlier run, and every run starts from an empty folder.
rm -rf "$out"
mkdir -p "$results"

# The flow would rebuild the netlist from the RTL, so we hand it ours as the
# output of its synthesis step and tell make that both files are up to date.
cp -p "$netlist" "$results/1_2_yosys.v"
cp -p "$root/syn/$top.sdc" "$results/1_2_yosys.sdc"

make -f "$flow/Makefile" \
  DESIGN_CONFIG="$config" \
  WORK_HOME="$out" \
  FLOW_HOME="$flow" \
  OPENROAD_EXE="$router" \
  SYNTH_NETLIST_FILES="$netlist" \
  NUM_CORES="${NUM_CORES:-4}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$@" finish

# Opens, dead ends and rings of the final wires, by metal alone. The layout
# report reads the count.
cat >"$out/wiring.tcl" <<END
read_db $results/6_final.odb
set report [open $reports/6_wiring.rpt w]
puts \$report "wiring faults [check_wiring]"
close \$report
END
"$router" -no_init -exit "$out/wiring.tcl" >"$reports/6_wiring.log" 2>&1
