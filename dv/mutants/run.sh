#!/usr/bin/env bash
# Runs rows of the mutation table, each on its own copy of the tree
#
#   run.sh [-b BUILD] [-j PARALLEL] [-r RESULTS] [-t TEST[,TEST...]] [ID...]
set -uo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
export root table=$root/dv/mutants/mutants.tsv
export build=$root/build limit=${MUTANT_TIMEOUT:-900} tests=""
parallel=3
results=""
while getopts b:j:r:t: option; do
  case $option in
    b) build=$(realpath -m "$OPTARG") ;;
    j) parallel=$OPTARG ;;
    r) results=$(realpath -m "$OPTARG") ;;
    t) tests=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

# Test run in a tree whose bench is built, from the same random initial state
# as in the test list: passed, killed, timeout or error.
# A failed check, assertion or cycle watchdog is a kill, a crash is not.
run_test() {
  local tree=$1 test=$2 log=$3 bench name seed init
  IFS=. read -r bench name seed <<< "$test"
  init=$(( $(printf '%s' "$test" | cksum | cut -d' ' -f1) % 2147483646 + 1 ))
  (cd "$tree" && timeout "$limit" "build/$bench/tb" +test="$name" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$init") > "$log" 2>&1
  case $? in
    124) echo timeout ;;
    *) if grep -q -e "^TEST FAILED" -e "Assertion failed" "$log"; then echo killed
       elif grep -q "^TEST PASSED: $name\$" "$log"; then echo passed
       else echo error; fi ;;
  esac
}

# Copy of the tree, and a bench built in it with the Makefile's flags but
# without coverage. Verilator is told not to merge its files for the compiler,
# so that the cache keeps every file that the fault leaves unchanged.
copy_tree() {
  mkdir -p "$1"
  cp -a "$root/Makefile" "$root/rtl" "$root/dv" "$root/syn" "$1/"
}

build_bench() {
  [[ -e "$1/build/$2/tb" ]] ||
    make -C "$1" --no-print-directory BUILD=build JOBS=2 COVERAGE=0 \
      EXTRA_router= VEXTRA="--output-groups 0" "build/$2/tb" >> "$1/../build_$2.log" 2>&1
  [[ -e "$1/build/$2/tb" ]]
}

# One row: find its old text, apply it to a copy, build and run its tests
run_row() {
  local id=$1 unit file line old new test found outcome="" result detail="" started built
  local dir=$build/mutants/$id
  IFS=$'\t' read -r _ unit file line _ _ old new test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n "$tests" ]] && test=$tests
  rm -rf "$dir"
  copy_tree "$dir/mutant"
  ln -s "$root" "$dir/gold"

  # Old text at its line, else its occurrence nearest that line, because edits
  # elsewhere in the file move lines and can repeat a short statement
  found=$(OLD="$old" awk '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) } t == ENVIRON["OLD"] { print NR }' "$dir/mutant/$file")
  if [[ " $(echo $found) " != *" $line "* ]]; then
    if [[ -z "$found" ]]; then
      outcome=line-gone detail="old text not in $file"
    else
      nearest=$(for n in $found; do echo "$(( n > line ? n - line : line - n )) $n"; done | sort -n | head -n 1 | cut -d' ' -f2)
      detail="line $line moved to $nearest (text at lines $(echo $found)); " line=$nearest
    fi
  fi

  if [[ -z "$outcome" ]]; then
    NEW="$new" awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
      "$dir/gold/$file" > "$dir/mutant/$file"
    diff "$dir/gold/$file" "$dir/mutant/$file" > "$dir/mutant.diff"

    # Tests in order until one kills; a test failing on the real tree counts for nothing
    for one in ${test//,/ }; do
      bench=${one%%.*}
      if [[ $bench == eqy ]]; then
        (cd "$dir" && TMPDIR=/tmp timeout "$limit" eqy -f "$root/dv/mutants/eqy/${one#eqy.}.eqy" -d eqy) > "$dir/$one.log" 2>&1
        grep -q "Successfully proved designs equivalent" "$dir/$one.log" && result=equivalent || result=unproved
      elif [[ "$(cat "$build/mutants/base/$one" 2> /dev/null)" != passed ]]; then
        result=no-baseline
      else
        started=$SECONDS
        if build_bench "$dir/mutant" "$bench"; then
          built=$SECONDS
          result=$(run_test "$dir/mutant" "$one" "$dir/$one.log")
          one+=" (build $((built - started)) s, run $((SECONDS - built)) s)"
        else
          result=no-build
        fi
      fi
      detail+="$one $result; "
      outcome=$result
      [[ $result == killed || $result == equivalent ]] && break
    done
  fi
  printf '%s\t%s\t%s\n' "$id" "$outcome" "${detail%; }" | tee "$dir/result"
  rm -rf "$dir/mutant"
}
export -f run_test copy_tree build_bench run_row

# Compiler cache, so that a row compiles little more than its own unit
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$build/mutants/ccache CCACHE_BASEDIR=$build/mutants
fi

# Rows to run: the given ones, or every live row that is not waived
if (($# == 0)); then
  set -- $(awk -F'\t' '/^M/ && $10 !~ /^waived/ { print $1 }' "$table")
  awk -F'\t' '/^M/ && $10 ~ /^waived/ { print $1 " is waived and does not run" }' "$table"
fi
for id in "$@"; do
  grep -q "^$id	" "$table" || { echo "no row $id in the table" >&2; exit 2; }
done
start=$(date +%s)

# Every simulation test of the rows, on a copy of the real tree first
base=$build/mutants/base
rm -rf "$base"
copy_tree "$base/tree"
for id in "$@"; do
  [[ -n "$tests" ]] && echo "${tests//,/ }" || awk -F'\t' -v id="$id" '$1 == id { gsub(/,/, " ", $9); print $9 }' "$table"
done | tr ' ' '\n' | grep -v '^eqy\.' | sort -u > "$base/tests"
cut -d. -f1 "$base/tests" | sort -u | xargs -P "$parallel" -I{} bash -c 'build_bench "$0" {}' "$base/tree"
xargs -P "$parallel" -I{} bash -c 'run_test "$0" {} "$0/../{}.log" > "$0/../{}"' "$base/tree" < "$base/tests"
for test in $(cat "$base/tests"); do
  [[ "$(cat "$base/$test")" == passed ]] || echo "$test does not pass on the real tree" >&2
done
echo "real tree built and run in $(($(date +%s) - start)) s"

# Rows side by side
printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_row {}' > /dev/null
declare -A total
for id in "$@"; do
  outcome=error detail="no result"
  [[ -f "$build/mutants/$id/result" ]] && IFS=$'\t' read -r _ outcome detail < "$build/mutants/$id/result"
  total[$outcome]=$((${total[$outcome]:-0} + 1))
  case $outcome in
    killed | equivalent) verdict=PASS ;;
    *) verdict=FAIL ;;
  esac
  printf '%-4s %-11s %s\n' "$id" "$outcome" "$detail"
  [[ -n "$results" ]] && echo "$verdict mutant.$id" >> "$results"
done
for outcome in "${!total[@]}"; do echo -n "${total[$outcome]} $outcome, "; done
echo "$# rows in $(($(date +%s) - start)) s"
