#!/usr/bin/env bash
# Equivalence of a netlist with the RTL:  eqcheck.sh NETLIST STAGES_DIR OUT_DIR [TOP FILE_LIST]
# or of a routed netlist with the synthesized one it was laid out from:
#                                         eqcheck.sh --layout SYNTH_NETLIST NETLIST OUT_DIR [TOP]
set -euo pipefail
layout=0
if [[ ${1:-} == --layout ]]; then
  layout=1
  golden_netlist=$(realpath "$2")
  shift 2
fi
netlist=$(realpath "$1")
if [[ $layout == 1 ]]; then
  out=$(realpath -m "$2")
  top=${3:-sfu_top}
else
  stages=$(realpath "$2")
  out=$(realpath -m "$3")
  top=${4:-sfu_top}
  file_list=${5:-rtl/sfu.f}
fi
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

# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder down.
cp "$netlist" "$out/in/net.v"

job_common() {
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "clock: ['clk']"
  echo "threads: ${EQ_THREADS:-2}"
  echo "budget_wall_s: ${EQ_BUDGET_S:-7200}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
}

if [[ $layout == 1 ]]; then
  # Layout keeps every register of the synthesized netlist under its name
  # and drops only those that nothing reads, so the two are compared
  # register by register from the first cycle, with the glitch rule on
  # clocks and clears on. Together with the synthesized netlist's proof
  # against the RTL this proves the routed netlist against the RTL.
  cp "$golden_netlist" "$out/in/golden.v"
  {
    echo "input_paths:"
    echo "  - ['in/golden.v']"
    echo "  - ['in/net.v']"
    job_common
    echo "registers: paired"
    echo "mode: strict"
  } >"$out/job.yaml"
else
  # reference from the RTL, macros kept as library cells
  lib_args=()
  for file in "${libs[@]}"; do
    lib_args+=(--lib "$file")
  done
  gatesyn ref --top "$top" "${lib_args[@]}" -D SFU_ASAP7_MACROS --ignore-assertions \
    --findings "$out/in/findings.txt" -o "$out/in/ref.v" -f "$file_list"
  cp -r "$stages" "$out/in/stages"

  # An x of the reference is compared as a value (golden_x: free): the
  # netlist has to agree whatever the x holds. The RTL reads no array or
  # vector past its end, and the proof shows that the x still in the
  # reference, the open defaults of a few choices, never reach an output.
  # The glitch rule on clocks and clears (control_rule) stays off. With free
  # registers the checker finds no partner of its own in the golden for the
  # flop of the reset synchronizer, which drives the clears, and stops at
  # the rule (control-hazard) without an answer, also with controls: plain
  # and the synchronizers kept registered. Glitches on the clock and on the
  # synchronized reset are therefore not checked here.
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    job_common
    echo "mode: replace"
    echo "golden_x: free"
    echo "control_rule: off"
    echo "coarse_cells: true"
    echo "hints: ['in/stages']"
  } >"$out/job.yaml"
fi

cd "$out"
status=0
eqcheck --config job.yaml || status=$?
if [[ $status -ne 0 ]]; then
  echo "equivalence: not proved (exit $status)"
  exit 1
fi
echo "equivalence: proved"
