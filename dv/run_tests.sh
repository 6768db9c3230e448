#!/usr/bin/env bash
# Builds each testbench named in the test list once, runs its tests and records one line per test.
set -u
list=$1
build=$2
results=$3
timeout_s=${FA_TEST_TIMEOUT:-900}
mkdir -p "$build/logs"
rm -f "$build/logs/times.txt"

declare -A built
while read -r bench test seed flag; do
  [[ -z "${bench:-}" || "$bench" == \#* ]] && continue
  name="$bench.$test.$seed"
  if [[ -z "${built[$bench]:-}" ]]; then
    if [[ "$bench" == ref ]]; then target="$build/ref/selftest"; else target="$build/$bench/tb"; fi
    # A bench the side-by-side build left unfinished (for example killed for
    # memory) is built again alone from an empty folder, because a broken
    # hierarchical build does not recover in place
    [[ "$bench" != ref && ! -e "$target" ]] && rm -rf "$build/$bench/obj"
    started=$SECONDS
    if make --no-print-directory "$target" > "$build/logs/build_$bench.log" 2>&1; then
      built[$bench]=ok
    else
      built[$bench]=fail
      tail -40 "$build/logs/build_$bench.log"
    fi
    echo "build $bench $((SECONDS - started)) s" >> "$build/logs/times.txt"
  fi
  log="$build/logs/$name.log"
  status=FAIL
  started=$SECONDS
  if [[ "${built[$bench]}" == ok ]]; then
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
  if [[ "$status" == FAIL && "${flag:-}" == known ]]; then status="FAIL-KNOWN"; fi
  echo "test $name $((SECONDS - started)) s" >> "$build/logs/times.txt"
  echo "$status $name ($((SECONDS - started)) s)" | tee -a "$results"
  if [[ "$status" != PASS ]]; then grep -m 5 -E "TEST FAILED|Error|error|Assertion|failed" "$log" | sed 's/^/    /'; fi
done < "$list"
exit 0
