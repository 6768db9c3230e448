#!/usr/bin/env bash
# Prints the closing line of a CI run and fails on any failure that is not a listed known issue.
results=$1
passed=$(grep -c '^PASS ' "$results" 2>/dev/null)
failed=$(grep -c '^FAIL' "$results" 2>/dev/null)
known=$(grep -c '^FAIL-KNOWN ' "$results" 2>/dev/null)
if [[ "$known" -gt 0 ]]; then
  echo "Known issues still failing (see README):"
  grep '^FAIL-KNOWN ' "$results" | sed 's/^FAIL-KNOWN /  /'
fi
echo "${passed:-0} passed, ${failed:-0} failed"
[[ $((failed - known)) -eq 0 && "$passed" -gt 0 ]]
