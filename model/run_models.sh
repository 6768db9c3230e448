#!/bin/bash
# Check every flush model with rumur, usage: model/run_models.sh [build directory]

build=${1:-/tmp/build_model}
here=$(dirname "$0")
limit=300
passed=0
failed=0

command -v rumur > /dev/null || { echo "rumur not found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$build"

for file in "$here"/*.m; do
  name=$(basename "$file" .m)
  log="$build/$name.log"

  # a first line "-- expect fail: TEXT" marks a model that must stop with TEXT
  expect=$(sed -n '1s/^-- expect fail: //p' "$file")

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
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
