#!/usr/bin/env bash
# Prints the closing line of a CI run. Known issues are listed apart and do not fail the run.
results=$1
passed=$(grep -c '^PASS ' "$results" 2>/dev/null)
failed=$(grep -c '^FAIL ' "$results" 2>/dev/null)
known=$(grep -c '^FAIL-KNOWN ' "$results" 2>/dev/null)
if [[ "$known" -gt 0 ]]; then
  echo "$known known issue(s) still failing, listed in the README and not counted below:"
  grep '^FAIL-KNOWN ' "$results" | sed 's/^FAIL-KNOWN /  /'
fi
echo "${passed:-0} passed, ${failed:-0} failed"
[[ "${failed:-0}" -eq 0 && "${passed:-0}" -gt 0 ]]
