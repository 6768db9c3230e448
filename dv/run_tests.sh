#!/usr/bin/env bash
# Builds each testbench named in the test list once, runs its tests and records one line per test.
set -u
list=$1
build=$2
results=$3
jobs=${4:-$(nproc)}
timeout_s=${FA_TEST_TIMEOUT:-900}
mkdir -p "$build/logs"
rm -f "$build/logs/times.txt" "$build/logs/"*.status

# Benches, each once and in list order
declare -A built
while read -r bench _; do
  [[ -z "${bench:-}" || "$bench" == \#* || -n "${built[$bench]:-}" ]] && continue
  if [[ "$bench" == ref ]]; then target="$build/ref/selftest"; else target="$build/$bench/tb"; fi
  # A bench the side-by-side build left unfinished (for example killed for
  # memory) is built again alone from an empty folder, because a broken
  # hierarchical build does not recover in place
  [[ "$bench" != ref && ! -e "$target" ]] && rm -rf "$build/$bench/obj"
  started=$SECONDS
  if make --no-print-directory -j "$jobs" "$target" > "$build/logs/build_$bench.log" 2>&1; then
    built[$bench]=ok
  else
    built[$bench]=fail
    tail -40 "$build/logs/build_$bench.log"
  fi
  echo "build $bench $((SECONDS - started)) s" >> "$build/logs/times.txt"
done < "$list"

# One test: its status and run time go to a file beside its log
run_one() {
  local bench=$1 test=$2 seed=$3 flag=$4 state=$5
  local name="$bench.$test.$seed" status=FAIL started=$SECONDS init_seed rc
  local log="$build/logs/$name.log"
  if [[ "$state" == ok ]]; then
    if [[ "$bench" == ref ]]; then
      timeout "$timeout_s" "$build/ref/selftest" > "$log" 2>&1 && grep -q "^SELFTEST PASSED" "$log" && status=PASS
    else
      # Random initial state, seeded from the test's name so that a rerun repeats it
      init_seed=$(( $(printf '%s' "$name" | cksum | cut -d' ' -f1) % 2147483646 + 1 ))
      echo "run: $bench/tb +test=$test +seed=$seed +verilator+rand+reset+2 +verilator+seed+$init_seed" > "$log"
      timeout "$timeout_s" "$build/$bench/tb" +test="$test" +seed="$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$init_seed" \
        +verilator+coverage+file+"$build/coverage/tests/$name.dat" >> "$log" 2>&1
      rc=$?
      if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED: $test" "$log" && ! grep -q "^TEST FAILED" "$log"; then
        status=PASS
      fi
    fi
  else
    echo "build of $bench failed" > "$log"
  fi
  if [[ "$status" == FAIL && "$flag" == known ]]; then status="FAIL-KNOWN"; fi
  echo "$status $((SECONDS - started))" > "$build/logs/$name.status"
}

# Tests side by side, the slow benches first so that the long tests do not
# start last
order=(mgmt torus)
{
  for bench in "${order[@]}"; do grep -E "^$bench " "$list"; done
  grep -v -E "^($(IFS='|'; echo "${order[*]}")) " "$list"
} | {
  while read -r bench test seed flag; do
    [[ -z "${bench:-}" || "$bench" == \#* ]] && continue
    while (($(jobs -r -p | wc -l) >= jobs)); do wait -n; done
    run_one "$bench" "$test" "$seed" "${flag:-}" "${built[$bench]}" &
  done
  wait
}

# Results in list order
while read -r bench test seed flag; do
  [[ -z "${bench:-}" || "$bench" == \#* ]] && continue
  name="$bench.$test.$seed"
  status=FAIL seconds=0
  [[ -f "$build/logs/$name.status" ]] && read -r status seconds < "$build/logs/$name.status"
  echo "test $name $seconds s" >> "$build/logs/times.txt"
  echo "$status $name ($seconds s)" | tee -a "$results"
  if [[ "$status" != PASS ]]; then grep -m 5 -E "TEST FAILED|Error|error|Assertion|failed" "$build/logs/$name.log" | sed 's/^/    /'; fi
done < "$list"
exit 0
