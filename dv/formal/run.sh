#!/usr/bin/env bash
# Runs every proof in this folder and prints one line per task.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${FORMAL_BUILD:-$root/build/formal}
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
cd "$here"

# one task, its status word taken from the solver's last line
run_task() {
  local sby=$1 task=${2:-}
  local name="${sby%.sby}${task:+_$task}"
  local start=$SECONDS
  sby -f -d "$out/$name" "$sby" $task >"$out/$name.log" 2>&1
  local rc=$?
  local status
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$name.log" | tail -n 1)
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    printf 'PASS %-24s %4ds\n' "$name" $((SECONDS - start))
  else
    # An undecided or broken run fails, because it proves nothing.
    printf 'FAIL %-24s %4ds (%s, rc=%d, log %s)\n' "$name" $((SECONDS - start)) \
      "${status:-no result}" "$rc" "$out/$name.log"
  fi
}
export -f run_task
export out

list=()
# a file without tasks runs as one task of its own name
# An *_unbounded task repeats a bounded one without the bound at several
# CPU-minutes, so it runs only with FORMAL_ALL=1.
for sby in *.sby; do
  tasks=$(sby --dumptasks "$sby")
  if [ -z "$tasks" ]; then
    list+=("$sby")
  fi
  for task in $tasks; do
    if [[ "$task" == *_unbounded && "${FORMAL_ALL:-0}" != 1 ]]; then
      continue
    fi
    list+=("$sby $task")
  done
done

if [ ${#list[@]} -eq 0 ]; then
  echo "FAIL no proof found in $here"
  exit 1
fi

printf '%s\n' "${list[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "${1:-}"' | tee "$out/summary.txt"

total=$(wc -l <"$out/summary.txt")
passed=$(grep -c '^PASS' "$out/summary.txt")
echo "$passed of ${#list[@]} proofs passed"
[ "$total" -eq ${#list[@]} ] && [ "$passed" -eq ${#list[@]} ]
