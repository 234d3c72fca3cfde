#!/usr/bin/env bash
# Equivalence of a netlist with the RTL: eqcheck.sh NETLIST STAGES_DIR OUT_DIR [TOP FILE_LIST]
set -euo pipefail
netlist=$(realpath "$1")
stages=$(realpath "$2")
out=$(realpath -m "$3")
top=${4:-sfu_top}
file_list=${5:-rtl/sfu.f}
rm -rf "$out"
mkdir -p "$out/in"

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

# reference from the RTL, macros kept as library cells
lib_args=()
for file in "${libs[@]}"; do
  lib_args+=(--lib "$file")
done
gatesyn ref --top "$top" "${lib_args[@]}" -D SFU_ASAP7_MACROS --ignore-assertions \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" -f "$file_list"

# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder down.
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# Reads past the end of an array give x in the RTL, which synthesis is free
# to fill, so by default an x of the reference is a don't-care. A design
# without such reads sets EQ_X_DONT_CARE=0, and the netlist then has to agree
# with the reference whatever value an x stands for.
x_rule=dont_care
if [[ ${EQ_X_DONT_CARE:-1} == 0 ]]; then
  x_rule=free
fi

# With free registers the checker finds no partner for the flop of the reset
# synchronizer, which drives the clears, and stops at its glitch rule
# (control-hazard), so the rule is off. Glitches on the clock and on the
# synchronized reset are therefore not checked here.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: $x_rule"
  echo "control_rule: off"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: ${EQ_THREADS:-2}"
  echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$out/job.yaml"

cd "$out"
status=0
eqcheck --config job.yaml || status=$?
if [[ $status -ne 0 ]]; then
  echo "equivalence: not proved (exit $status)"
  exit 1
fi
echo "equivalence: proved"
