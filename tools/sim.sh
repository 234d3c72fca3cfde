#!/usr/bin/env bash
# One simulation run: sim.sh OUT_DIR TOP SEED [FILE.f|FILE.c|PARAM=V|+ARG|RANDOM_INIT=MODULE ...]
set -euo pipefail
out=$1
top=$2
seed=$3
shift 3
mkdir -p "$out"

args=()
for word in "$@"; do
  case "$word" in
    *.f) args+=(-f "$word") ;;
    RANDOM_INIT=*) args+=("--two-state=random:$seed" --two-state-module "${word#RANDOM_INIT=}") ;;
    +*) args+=("$word") ;;
    *=*) args+=(-G "$word") ;;
    *) args+=("$word") ;;
  esac
done

exec poppy sim --top "$top" --seed "$seed" --cache "$out/cache" "${args[@]}"
