#!/usr/bin/env bash
# Runs the SymbiYosys tasks of the reduced router side by side and records one line per proof.
set -u
build=$1
results=$2
shift 2
tasks=("$@")
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Each task runs one engine process. At most FA_FORMAL_JOBS tasks run at once,
# by default three or the number of cores if fewer.
cores=$(nproc 2> /dev/null || echo 1)
jobs_max=${FA_FORMAL_JOBS:-$((cores < 3 ? cores : 3))}
for task in "${tasks[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs_max)); do
    wait -n
  done
  rm -rf "${build:?}/$task"
  (cd "$here" && sby -f -d "$build/$task" fa_router.sby "$task" > "$build/$task.log" 2>&1) &
done
wait

# A proof passes only when sby reports PASS. Timeouts, errors and unknown results fail.
# Tasks named in FA_FORMAL_KNOWN are open items of the README and are recorded as known.
rc=0
for task in "${tasks[@]}"; do
  status=$(head -n 1 "$build/$task/status" 2>/dev/null | cut -d' ' -f1)
  elapsed=$(grep -m 1 -oE "Elapsed clock time \[H:MM:SS \(secs\)\]: [0-9:]+ \([0-9]+\)" "$build/$task.log" |
    grep -oE "\([0-9]+\)" | tr -d '()')
  if [[ "$status" == PASS ]]; then
    echo "PASS formal-$task (${elapsed:-?} s)" | tee -a "$results"
  else
    rc=1
    label=FAIL
    [[ " ${FA_FORMAL_KNOWN:-} " == *" $task "* ]] && label=FAIL-KNOWN
    echo "$label formal-$task (${status:-no status}, ${elapsed:-?} s)" | tee -a "$results"
    grep -E "failed assertion|Assert failed|returned FAIL|ERROR|TIMEOUT|UNKNOWN" "$build/$task.log" | head -n 5 | sed 's/^/    /'
  fi
done
exit $rc
