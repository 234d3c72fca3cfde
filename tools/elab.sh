#!/usr/bin/env bash
# Elaboration check of the whole design: elab.sh FILE.f TOP [PARAM=V ...]
set -euo pipefail
flist=$1
top=$2
shift 2
params=()
for word in "$@"; do
  params+=(-G "$word")
done
exec gatesyn lint --top "$top" --rules chip --no-latches "${params[@]}" -f "$flist"
