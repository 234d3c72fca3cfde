#!/usr/bin/env bash
# Runs one top-level test: run_test.sh TEST SEED [PARAM=VALUE ...] [+PLUSARG ...] [RANDOM_INIT=sfu_top]
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -lt 2 ]; then
  echo "usage: $0 TEST SEED [PARAM=VALUE ...] [+PLUSARG ...] [RANDOM_INIT=sfu_top]" >&2
  exit 2
fi
test=$1
seed=$2
shift 2

out=build/tests/${test}_${seed}
for word in "$@"; do
  case "$word" in
    *=*) out=${out}_${word//[^A-Za-z0-9]/} ;;
  esac
done
mkdir -p "$out"

status=0
tools/sim.sh "$out" tb "$seed" dv/tb.f dv/models/sfu_models.c "+TEST=$test" "$@" \
  2>&1 | tee "$out/sim.log" || status=$?

if [ $status -ne 0 ] || ! grep -q "^TEST $test PASS" "$out/sim.log"; then
  echo "run_test: $test seed $seed failed, log in $out/sim.log" >&2
  exit 1
fi
