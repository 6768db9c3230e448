#!/bin/bash
# Check every flush model with rumur, usage: model/run_models.sh [build directory]

build=${1:-/tmp/build_model}
here=$(dirname "$0")
limit=300
passed=0
failed=0

command -v rumur > /dev/null || { echo "rumur not found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$build"

# check NAME FILE EXPECT: an empty EXPECT means no error may be found, otherwise
# the checker must stop with the text EXPECT
check() {
  local name=$1 file=$2 expect=$3
  local log="$build/$name.log" start status seconds states verdict

  start=$(date +%s)
  rumur --threads 2 "$file" --output "$build/$name.c" > "$build/$name.gen" 2>&1 \
    && gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    && timeout "$limit" "$build/$name" --colour off > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -E '^[[:space:]]+[0-9]+ states' "$log" 2> /dev/null | sed 's/^[[:space:]]*//')

  if [ "$status" -eq 124 ]; then
    verdict="FAIL (over $limit s)"
  elif [ -z "$expect" ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      verdict="PASS"
    else
      verdict="FAIL (exit $status, see $log)"
    fi
  elif [ "$status" -ne 0 ] && grep -qF "$expect" "$log"; then
    verdict="PASS (fails as expected: $expect)"
  else
    verdict="FAIL (expected \"$expect\", exit $status, see $log)"
  fi

  case "$verdict" in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "$name: $verdict, $seconds s, $states"
}

# variant NAME SED EXPECT: the message model with its constants rewritten
variant() {
  sed -e "$2" "$here/flush_msgs.m" > "$build/flush_msgs_$1.m"
  check "flush_msgs_$1" "$build/flush_msgs_$1.m" "$3"
}

check flush_msgs "$here/flush_msgs.m" ""
check flush_pipe "$here/flush_pipe.m" ""

# Older emission rule on the mesh: an output sends its next token once it has
# sent the previous one, whether or not its router has retired
variant old_rule 's/^  RunRing2: true;/  RunRing2: false;/; s/^  RunRing3: true;/  RunRing3: false;/; s/^  EmitRouterParity: true;/  EmitRouterParity: false;/' \
  "token sent on a stale flag"

# The mesh without tile 3, where tile 2 cannot route to tile 1
variant bent 's/^  RunRing2: true;/  RunRing2: false;/; s/^  RunRing3: true;/  RunRing3: false;/; s/^  RunMesh: true;/  RunMesh: false;/; s/^  RunBent: false;/  RunBent: true;/' \
  'invariant "two steps at most" failed'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
