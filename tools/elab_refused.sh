#!/usr/bin/env bash
# A build that elaboration must refuse for one reason: elab_refused.sh FILE.f TOP REASON [PARAM=V ...]
# The design refuses a build by instantiating a module that exists nowhere and
# whose name holds REASON. The check passes only when elaboration fails and
# every error is such a missing module.
set -uo pipefail
flist=$1
top=$2
reason=$3
shift 3
params=()
for word in "$@"; do
  params+=(-G "$word")
done

log=$(gatesyn lint --top "$top" --rules chip --no-latches "${params[@]}" -f "$flist" 2>&1)
status=$?
errors=$(grep '^ERROR' <<<"$log" || true)
others=$(grep -v "\[SV-001\] .* there is no module, interface, program or primitive '[A-Za-z0-9_]*${reason}[A-Za-z0-9_]*'$" <<<"$errors" || true)

if [ $status -eq 0 ]; then
  echo "elab_refused: $top $* elaborated, but must be refused ($reason)" >&2
  exit 1
fi
if [ -z "$errors" ] || [ -n "$others" ]; then
  echo "elab_refused: $top $* failed for another reason than $reason:" >&2
  echo "$log" >&2
  exit 1
fi
echo "$top $* refused: $reason"
