#!/usr/bin/env bash
# Runs rows of the mutation table, each on its own copy of the tree
#
#   run.sh [-b BUILD] [-j PARALLEL] [-r RESULTS] [-t TEST[,TEST...]] [ID...]
set -uo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
export root table=$root/dv/mutants/mutants.tsv
export build=$root/build limit=${MUTANT_TIMEOUT:-900} tests=""
parallel=$(nproc)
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

# Test run on a built bench, from the same random initial state as in the
# test list: passed, killed, timeout or error.
# A failed check, assertion or cycle watchdog is a kill, a crash is not.
run_test() {
  local benches=$1 test=$2 log=$3 bench name seed init
  IFS=. read -r bench name seed <<< "$test"
  init=$(( $(printf '%s' "$test" | cksum | cut -d' ' -f1) % 2147483646 + 1 ))
  timeout "$limit" "$benches/$bench/tb" +test="$name" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$init" +verilator+coverage+file+"$log.dat" > "$log" 2>&1
  case $? in
    124) echo timeout ;;
    *) if grep -q -e "^TEST FAILED" -e "Assertion failed" "$log"; then echo killed
       elif grep -q "^TEST PASSED: $name\$" "$log"; then echo passed
       else echo error; fi ;;
  esac
}

copy_tree() {
  mkdir -p "$1"
  cp -a "$root/Makefile" "$root/rtl" "$root/dv" "$root/syn" "$1/"
}

# Bench of a mutant tree, built from a copy of the real tree's object folder.
# Verilator rewrites every file it generates, so each file that the fault left
# unchanged gets back the time of its real-tree copy and make compiles only
# the others. A changed header rebuilds the precompiled header and everything
# after it. The generated makefile names the reference model by the tree's
# own path, so a makefile that differs only there keeps its time too, because
# a changed makefile rebuilds the runtime objects. The build is refused unless
# Verilator read the mutated source and the bench was linked again.
build_mutant() {
  local tree=$1 bench=$2 file=$3 log=$4
  local gold=$build/$bench/obj obj=$tree/build/$bench/obj stamp=$tree/build/$bench/verilated
  local header_changed=0 changed=0 name
  mkdir -p "$tree/build/$bench"
  cp -a "$gold" "$tree/build/$bench/" || return 1
  rm -f "$obj/Vtb_$bench.mk" "$tree/build/$bench/tb"
  touch "$stamp"
  make -C "$tree" --no-print-directory BUILD=build "build/$bench/obj/Vtb_$bench.mk" >> "$log" 2>&1 || return 1

  while read -r name; do
    if cmp -s "$obj/$name" "$gold/$name" ||
       { [[ $name == *.mk ]] && cmp -s <(grep -v dv/ref "$obj/$name") <(grep -v dv/ref "$gold/$name"); }; then
      touch -r "$gold/$name" "$obj/$name"
    else
      [[ $name == *.h ]] && header_changed=1
      [[ $name == *.cpp || $name == *.h ]] && changed=$((changed + 1))
      echo "changed: $name" >> "$log"
    fi
  done < <(find "$obj" -maxdepth 1 -type f -newer "$stamp" -printf '%f\n')
  if ((header_changed)); then touch "$obj"/*__pch.h; fi
  echo "$changed generated files changed" >> "$log"

  make -C "$tree" --no-print-directory BUILD=build -o "build/$bench/obj/Vtb_$bench.mk" "build/$bench/tb" >> "$log" 2>&1
  cat "$tree/build/$bench/build.log" >> "$log"
  [[ -x "$tree/build/$bench/tb" && "$tree/build/$bench/tb" -nt "$tree/$file" ]] || return 1
  [[ "$(grep -F "\"$file\"" "$obj/Vtb_${bench}__verFiles.dat" | cut -d'"' -f2)" != \
     "$(grep -F "\"$file\"" "$gold/Vtb_${bench}__verFiles.dat" | cut -d'"' -f2)" ]] || return 1
  ((changed > 0)) || echo unchanged
}

# One row: find its old text, apply it to a copy, build and run its tests
run_row() {
  local id=$1 unit file line old new test found outcome="" result detail="" started built state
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
        if state=$(build_mutant "$dir/mutant" "$bench" "$file" "$dir/build_$bench.log"); then
          built=$SECONDS
          result=$(run_test "$dir/mutant/build" "$one" "$dir/$one.log")
          # A model that came out identical to the real tree's cannot be
          # told apart by any test, so its row is not counted as killed
          [[ $state == unchanged ]] && result=unchanged
          one+=" (build $((built - started)) s, $(grep -m 1 -o "^[0-9]* generated" "$dir/build_$bench.log") files changed, run $((SECONDS - built)) s)"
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
export -f run_test copy_tree build_mutant run_row

# The real tree's compiler cache, for what the file times cannot save, such
# as the router block of a hierarchical bench. The precompiled header is only
# cached with these sloppiness settings.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$build/ccache CCACHE_BASEDIR=$build/mutants \
    CCACHE_SLOPPINESS=pch_defines,time_macros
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

# Every simulation test of the rows on the real tree's benches first, which
# are built here when the test list has not built them
base=$build/mutants/base
rm -rf "$base"
mkdir -p "$base"
for id in "$@"; do
  [[ -n "$tests" ]] && echo "${tests//,/ }" || awk -F'\t' -v id="$id" '$1 == id { gsub(/,/, " ", $9); print $9 }' "$table"
done | tr ' ' '\n' | grep -v '^eqy\.' | sort -u > "$base/tests"
for bench in $(cut -d. -f1 "$base/tests" | sort -u); do
  make -C "$root" --no-print-directory -j "$parallel" BUILD="$build" "$build/$bench/tb" > "$base/build_$bench.log" 2>&1 ||
    tail -20 "$base/build_$bench.log"
done
xargs -P "$parallel" -I{} bash -c 'run_test "$build" {} "$0/{}.log" > "$0/{}"' "$base" < "$base/tests"
for test in $(cat "$base/tests"); do
  [[ "$(cat "$base/$test")" == passed ]] || echo "$test does not pass on the real tree" >&2
done
echo "real tree built and run in $(($(date +%s) - start)) s"

# Rows side by side under one make, whose job slots the rows' own builds share,
# so that a row whose fault renames Verilator's temporaries and recompiles its
# whole bench gets the slots the other rows leave free
printf 'SHELL := /bin/bash\nrows := %s\nall: $(rows)\n.PHONY: $(rows)\n$(rows):\n\t+@run_row $@ > /dev/null\n' "$*" \
  > "$build/mutants/rows.mk"
make --no-print-directory -k -j "$parallel" -f "$build/mutants/rows.mk"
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
