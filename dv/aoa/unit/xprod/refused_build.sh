#!/usr/bin/env bash
# Passes when the N = 256, W = 64 build stops at elaboration on the multiplier check
set -uo pipefail
cd "$(dirname "$0")/../../../.."

out=build/aoa_xprod_refused
mkdir -p "$out"
tools/sim.sh "$out" tb_aoa_xprod 1 dv/aoa/unit/xprod/tb.f FFT_N=256 WINDOW=64 >"$out/sim.log" 2>&1
status=$?

if [[ $status -ne 0 ]] && grep -q "sfu_aoa_xprod_too_many_multipliers" "$out/sim.log" &&
  ! grep -q "PASS tb_aoa_xprod" "$out/sim.log"; then
  echo "PASS aoa_xprod_refused FFT_N=256 WINDOW=64"
  exit 0
fi
echo "FAIL aoa_xprod_refused: the build was not refused by the multiplier check, log in $out/sim.log"
exit 1
