#!/usr/bin/env bash
# Runs rows of the mutation table, each on its own copy of the tree
#
#   run.sh [-j JOBS] [-b BUILD_DIR] [-r RESULTS] [-t TEST[,TEST...]] [-k] [ID...]
#
# Without IDs every row of dv/mutants/mutants.tsv runs against its own test.
# Tests are named bench.test.seed as in dv/tests.list. -t runs the rows against
# other listed tests, in order until one kills, -r appends PASS or FAIL
# mutant.<id> lines and -k keeps the copies.
set -uo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
list=$root/dv/tests.list
jobs=${MUTANT_JOBS:-2}
build_root=${MUTANT_BUILD:-/tmp/build_mut}
results=""
other_test=""
keep=0
test_timeout=${MUTANT_TIMEOUT:-1800}

while getopts "j:b:r:t:k" option; do
  case $option in
    j) jobs=$OPTARG ;;
    b) build_root=$OPTARG ;;
    r) results=$OPTARG ;;
    t) other_test=$OPTARG ;;
    k) keep=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

mkdir -p "$build_root"
build_root=$(cd "$build_root" && pwd)
[[ -n "$results" ]] && results=$(cd "$(dirname "$results")" && pwd)/$(basename "$results")

# ccache keeps the unchanged part of a bench between rows
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_BASEDIR=$build_root
fi

trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  echo "${text%"${text##*[![:space:]]}"}"
}

row_field() {
  awk -F'\t' -v id="$1" -v n="$2" '$1 == id { print $n }' "$table"
}

in_list() {
  local bench=${1%%.*} rest=${1#*.}
  grep -qE "^$bench +${rest%.*} +${rest##*.}( |$)" "$list"
}

# Copy of the snapshot that the run takes of the tree at its start, so that
# edits made to the tree during a run reach neither the baselines nor the rows
copy_tree() {
  mkdir -p "$1"
  cp -a "$build_root/snapshot/." "$1"
}

# Builds a bench in a copy of the tree
build_bench() {
  local src=$1 bench=$2 log=$3
  (cd "$src" && make --no-print-directory BUILD=build "build/$bench/tb") > "$log" 2>&1
}

# Runs one test in a copy where its bench is built. Prints the outcome:
# passed, killed, timeout or error.
run_test() {
  local src=$1 test=$2 log=$3
  local bench=${test%%.*} rest=${test#*.}
  local name=${rest%.*} seed=${rest##*.} rc

  (cd "$src" && timeout "$test_timeout" "build/$bench/tb" +test="$name" +seed="$seed") > "$log" 2>&1
  rc=$?

  # A failed test or assertion is a kill, the bench's cycle watchdog included.
  # A wall-clock time-out or a crash without either is not.
  if ((rc == 124)); then
    echo timeout
  elif grep -q -e "^TEST FAILED" -e "Assertion failed" "$log"; then
    echo killed
  elif ((rc == 0)) && grep -q "^TEST PASSED: $name\$" "$log"; then
    echo passed
  else
    echo error
  fi
}

# Unmodified runs of the tests of one bench, so that a kill is never a test
# that fails anyway
run_baseline() {
  local bench=$1 dir=$build_root/baseline/$1 test
  shift
  rm -rf "$dir"
  mkdir -p "$dir"
  copy_tree "$dir/src"
  if build_bench "$dir/src" "$bench" "$dir/build.log"; then
    for test in "$@"; do
      run_test "$dir/src" "$test" "$dir/$test.log" > "$dir/$test.outcome"
    done
  else
    for test in "$@"; do echo no-build > "$dir/$test.outcome"; done
  fi
  ((keep)) || rm -rf "$dir/src"
}

# Tests of a row: its own, or the comma-separated list given with -t
row_tests() {
  if [[ -n "$other_test" ]]; then
    tr ',' '\n' <<< "$other_test"
  else
    row_field "$1" 9
  fi
}

run_row() {
  local id=$1 dir=$build_root/$id
  local file line old new test bench outcome="" detail="" actual found matches result
  local -A built
  file=$(row_field "$id" 3)
  line=$(row_field "$id" 4)
  old=$(row_field "$id" 7)
  new=$(row_field "$id" 8)
  rm -rf "$dir"
  mkdir -p "$dir"
  copy_tree "$dir/src"

  # The old text at its line, or exactly once elsewhere in the file
  actual=$(sed -n "${line}p" "$dir/src/$file" 2> /dev/null)
  if [[ "$(trim "$actual")" != "$old" ]]; then
    matches=$(OLD_TEXT=$old awk '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) } t == ENVIRON["OLD_TEXT"] { print NR }' \
      "$dir/src/$file" 2> /dev/null)
    found=$(wc -w <<< "$matches")
    if ((found == 1)); then
      detail="line moved from $line to $matches, "
      line=$matches
    else
      line=""
    fi
  fi

  if [[ -z "$line" ]]; then
    outcome=line-gone
    test=$(row_tests "$id" | head -1)
    detail="$file no longer holds the old text once"
  else
    NEW_TEXT=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
      "$dir/src/$file" > "$dir/mutant.sv"
    cp "$dir/mutant.sv" "$dir/src/$file"
    diff "$build_root/snapshot/$file" "$dir/src/$file" > "$dir/mutant.diff"

    # Tests in order until one kills; the row survives if one ran and none killed
    for test in $(row_tests "$id"); do
      bench=${test%%.*}
      if [[ "$(cat "$build_root/baseline/$bench/$test.outcome")" != passed ]]; then
        result=no-baseline
        detail+="$test does not pass on the unmodified tree, "
      else
        if [[ -z "${built[$bench]:-}" ]]; then
          build_bench "$dir/src" "$bench" "$dir/build_$bench.log" && built[$bench]=ok || built[$bench]=fail
        fi
        if [[ "${built[$bench]}" == fail ]]; then
          result=no-build
          detail+="$(grep -m 1 "%Error" "$dir/build_$bench.log"), "
        else
          result=$(run_test "$dir/src" "$test" "$dir/$test.log")
          case $result in
            killed) detail+=$(grep -m 1 -e "^TEST FAILED" -e "Assertion failed" "$dir/$test.log") ;;
            timeout) detail+="$test: no end after $test_timeout s, " ;;
            error) detail+="$test: $(tail -1 "$dir/$test.log"), " ;;
          esac
        fi
      fi
      if [[ "$result" == killed ]]; then
        outcome=killed
        break
      elif [[ "$result" == passed ]]; then
        outcome=survived
      elif [[ -z "$outcome" || "$outcome" != survived ]]; then
        outcome=$result
      fi
    done
  fi

  detail=${detail%, }
  printf '%s\t%s\t%s\t%s\n' "$id" "$outcome" "$test" "$detail" > "$dir/result"
  printf '%-4s %-11s %-30s %s\n' "$id" "$outcome" "$test" "${detail:0:120}"
  ((keep)) || rm -rf "$dir/src"
}

# Rows to run
if (($# > 0)); then
  ids=("$@")
else
  mapfile -t ids < <(grep -v '^#' "$table" | cut -f1 | grep .)
fi
for id in "${ids[@]}"; do
  [[ -n "$(row_field "$id" 1)" ]] || { echo "no row $id in the table" >&2; exit 2; }
  for test in $(row_tests "$id"); do
    in_list "$test" || { echo "$id: $test is not in the test list" >&2; exit 2; }
  done
done

start=$(date +%s)

# Snapshot of the tree, without builds and history
rm -rf "$build_root/snapshot"
mkdir -p "$build_root/snapshot"
(cd "$root" && tar --exclude=./build --exclude=./.git --exclude="./${build_root#"$root"/}" -cf - .) |
  tar -xf - -C "$build_root/snapshot"

# Unmodified runs, one build per bench
mapfile -t tests < <(for id in "${ids[@]}"; do row_tests "$id"; done | sort -u)
for bench in $(printf '%s\n' "${tests[@]}" | cut -d. -f1 | sort -u); do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  # shellcheck disable=SC2046
  run_baseline "$bench" $(printf '%s\n' "${tests[@]}" | grep "^$bench\.") &
done
wait
for test in "${tests[@]}"; do
  echo "baseline $test: $(cat "$build_root/baseline/${test%%.*}/$test.outcome")"
done

for id in "${ids[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_row "$id" &
done
wait

# Summary, and one line per row for the results file
declare -A total
for id in "${ids[@]}"; do
  outcome=$(cut -f2 "$build_root/$id/result")
  total[$outcome]=$((${total[$outcome]:-0} + 1))
  if [[ -n "$results" ]]; then
    if [[ "$outcome" == killed ]]; then
      echo "PASS mutant.$id" >> "$results"
    else
      echo "FAIL mutant.$id" >> "$results"
    fi
  fi
done
summary="${#ids[@]} rows:"
for outcome in killed survived no-build line-gone timeout error no-baseline; do
  summary+=" ${total[$outcome]:-0} $outcome,"
done
echo "${summary%,} in $((($(date +%s) - start) / 60)) min"
