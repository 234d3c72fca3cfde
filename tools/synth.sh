#!/usr/bin/env bash
# Synthesis at the slow corner: synth.sh OUT_DIR [TOP FILE_LIST UNIT..]
set -euo pipefail
out=$1
top=${2:-sfu_top}
file_list=${3:-rtl/sfu.f}
sdc=syn/$top.sdc
if [[ $# -gt 3 ]]; then
  units=("${@:4}")
else
  units=(sfu_fe sfu_acq sfu_fft sfu_fpd sfu_tsu sfu_rng sfu_trk sfu_host)
fi
threads=${SYNTH_THREADS:-$(nproc)}
for tool in gatesyn sta; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found"; exit 1; }
done
period=$(sed -n 's/^set clk_period \([0-9][0-9]*\)$/\1/p' "$sdc")
[[ -n $period ]] || { echo "synth: no clk_period in $sdc"; exit 1; }
mkdir -p "$out"
rm -rf "$out/stages"

lib=${FLOW_HOME:?FLOW_HOME must name the flow folder}/platforms/asap7/lib/NLDM
libs=(
  "$lib"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$lib"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$lib"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$lib"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$lib"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  "$lib"/fakeregfile_64x64.lib
  "$lib"/fakeram7_256x256.lib
)

gatesyn tools/synth.tcl "$out" "$threads" "$top" "$file_list" "$sdc" "${libs[@]}" 2>&1 | tee "$out/synth.log"

# A constraint that synthesis could not apply is only a warning there.
if grep -E "\[SDC-[0-9]+\]" "$out/synth.log"; then
  echo "synth: the constraints did not all apply"
  exit 1
fi

# cells and area per unit, from a second run that keeps the unit borders
if [[ ${SYNTH_UNITS:-1} == 1 ]]; then
  mkdir -p "$out/units"
  SYNTH_KEEP_UNITS="${units[*]}" gatesyn tools/synth.tcl "$out/units" "$threads" "$top" "$file_list" "$sdc" \
    "${libs[@]}" >"$out/units/synth.log" 2>&1
  awk '/^=== sfu_/ { unit = $2 } unit != "" && / cells$/ { printf "%-14s %8d cells %10.1f um2\n", unit, $1, $2; unit = "" }' \
    "$out/units/stat_units.txt" >"$out/units.txt"
  # one line per unit and one for the whole design
  for unit in "$top" "${units[@]}"; do
    grep -q "^$unit " "$out/units.txt" || { echo "synth: no figures for $unit"; exit 1; }
  done
fi

# hold at the fast corner
# Synthesis times no hold, so the static timer of the layout flow reads the
# netlist with the fast libraries. Clocks are ideal and wires absent here, and
# hold is repaired after clock tree synthesis, so the figure only informs.
fast=()
for file in "${libs[@]}"; do
  fast+=("${file/_SS_/_FF_}")
done
cat >"$out/hold.tcl" <<END
foreach file {${fast[*]}} { read_liberty \$file }
read_verilog $out/$top.v
link_design $top
read_sdc $sdc
report_checks -path_delay min -group_path_count 20 -format end
report_checks -path_delay min
report_worst_slack -min
report_tns -min
END
sta -no_init -exit "$out/hold.tcl" >"$out/hold.txt" 2>&1 || { echo "synth: hold timing did not run"; exit 1; }
grep -q "worst slack min" "$out/hold.txt" || { echo "synth: no hold slack in $out/hold.txt"; exit 1; }

# every report is there and setup is met
for file in "$top.v" stat.txt timing.txt hold.txt; do
  [[ -s $out/$file ]] || { echo "synth: missing $out/$file"; exit 1; }
done
grep -q "worst setup slack" "$out/timing.txt" || { echo "synth: no slack in the timing report"; exit 1; }

# The verdict is the slack of the whole design by the layout estimate and the
# 5% derate (FLOW-040). The paths of the timing report are timed before any
# repair and run up to about a tenth of the period later.
summary=$(grep "FLOW-040" "$out/synth.log" || true)
[[ -n $summary ]] || { echo "synth: no timing summary in the log"; exit 1; }
echo "$summary"
grep -q "the clock of $period ps" <<<"$summary" || { echo "synth: the summary does not time the clock of $period ps"; exit 1; }
# Layout, equivalence and gate-level runs set SYNTH_ESTIMATE=warn, because
# layout repair can still meet a clock that the estimate misses by a little,
# and the layout's own timing is the verdict there.
if grep -q "missed by" <<<"$summary"; then
  echo "synth: setup missed at the slow corner"
  [[ ${SYNTH_ESTIMATE:-} == warn ]] || exit 1
fi
grep "worst slack min" "$out/hold.txt" || true
if [[ ${SYNTH_UNITS:-1} == 1 ]]; then
  cat "$out/units.txt"
fi
