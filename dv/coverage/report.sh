#!/usr/bin/env bash
# Merges the coverage data of a test list run and checks it against the targets.
#
#   report.sh COVERAGE_DIR RESULTS "BENCH..."
#
# COVERAGE_DIR/tests holds one .dat file per test, named bench.test.seed.dat.
# Line and branch coverage come from every test. Cover points come from the
# tests of the named benches only, which hold whole routers, because the unit
# benches drive a unit with stimulus that no router would produce. The merged
# data, the list of points not hit and the annotated sources are written to
# COVERAGE_DIR. One PASS or FAIL line per check is appended to RESULTS.
set -uo pipefail
export LC_ALL=C

dir=$1
results=$2
point_benches=${3:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
exclusions=$root/dv/coverage/exclusions.txt
line_target=90
branch_target=90
merged=$dir/merged.dat
merged_points=$dir/merged_points.dat

record() {
  echo "$1" | tee -a "$results"
}

fail_all() {
  echo "$1"
  record "FAIL coverage-lines"
  record "FAIL coverage-branches"
  record "FAIL coverage-points"
  exit 1
}

command -v verilator_coverage > /dev/null || fail_all "verilator_coverage not found"
shopt -s nullglob
inputs=("$dir"/tests/*.dat)
[[ ${#inputs[@]} -gt 0 ]] || fail_all "no coverage data in $dir/tests"
[[ -f "$exclusions" ]] || fail_all "missing $exclusions"
echo "merging ${#inputs[@]} coverage files"
rm -f "$merged"
verilator_coverage --write "$merged" "${inputs[@]}" || fail_all "verilator_coverage could not merge the data"
point_inputs=()
for bench in $point_benches; do point_inputs+=("$dir"/tests/"$bench".*.dat); done
[[ ${#point_inputs[@]} -gt 0 ]] || fail_all "no coverage data from the benches $point_benches"
rm -f "$merged_points"
verilator_coverage --write "$merged_points" "${point_inputs[@]}" ||
  fail_all "verilator_coverage could not merge the data of $point_benches"

# Every coverage_off pragma in the RTL must be listed as an exclusion
pragma_missing=0
while IFS=: read -r file line _; do
  if ! grep -qE "^${file}:${line}[[:space:]]+pragma[[:space:]]+[^[:space:]]" "$exclusions"; then
    echo "coverage_off pragma at $file:$line is not listed in $exclusions"
    pragma_missing=1
  fi
done < <(cd "$root" && grep -nE "verilator[[:space:]]+coverage_off" rtl/*.sv | grep -vE "_(chk|cov)\.sv:")

# Points are summed over instances, parameter sets, benches and tests, per
# source location. Lines and branches are Verilator's own point types: a line
# point is a block of statements, a branch point one arm of an if or of the
# conditional operator.
awk -v excl="$exclusions" -v missed="$dir/missed.txt" -v points="$dir/points.txt" \
    -v line_target="$line_target" -v branch_target="$branch_target" '
  BEGIN {
    while ((getline entry < excl) > 0) {
      if (entry ~ /^[[:space:]]*(#|$)/) continue
      split(entry, word, /[[:space:]]+/)
      if (word[2] == "pragma") continue
      if (word[3] == "") { print "exclusion without a reason: " entry; bad = 1; continue }
      excluded[word[1] " " word[2]] = 1
      used[word[1] " " word[2]] = 0
    }
  }
  FNR == 1 { points_file = (FILENAME ~ /merged_points\.dat$/) }
  /^C / {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, field, "\001")
    delete kv
    for (k = 1; k <= n; k++) {
      if (field[k] == "") continue
      split(field[k], pair, "\002")
      kv[pair[1]] = pair[2]
    }
    if (kv["t"] == "user") {
      # A cover module built with parameters has a page suffix per parameter set (__P1, __S8)
      if (!points_file || kv["page"] !~ /^v_user\/fa_[a-z0-9_]*_cov(__[PS][0-9]+)*$/) next
      cover[kv["o"]] += count
      next
    }
    if (points_file) next
    if (kv["t"] != "line" && kv["t"] != "branch") next
    if (kv["f"] !~ /^rtl\// || kv["f"] ~ /_(chk|cov)\.sv$/) next
    id = kv["f"] ":" kv["l"] ":" kv["n"] " " kv["o"]
    where = kv["f"] ":" kv["l"]
    kind[id] = kv["t"]
    hits[id] += count
    loc[id] = where " " kv["o"]
  }
  END {
    for (id in hits) {
      split(loc[id], part, " ")
      ekey = part[1] " " part[2]
      if (ekey in excluded) { used[ekey]++; continue }
      if (kind[id] == "line") { lines++; if (hits[id] > 0) lines_hit++; else print "line   " loc[id] > missed }
      else { branches++; if (hits[id] > 0) branches_hit++; else print "branch " loc[id] > missed }
    }
    for (e in used) if (used[e] == 0) { print "exclusion matches no point: " e; bad = 1 }
    close(missed)
    total = 0; hit = 0
    for (name in cover) {
      total++
      state = (cover[name] > 0) ? "HIT   " : "MISSED"
      if (cover[name] > 0) hit++
      printf "%s %-32s %d\n", state, name, cover[name] > points
    }
    close(points)
    system("sort -k2 " points)
    line_pct = lines ? 100 * lines_hit / lines : 0
    branch_pct = branches ? 100 * branches_hit / branches : 0
    printf "lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), cover points %d of %d hit\n", \
      lines_hit, lines, line_pct, branches_hit, branches, branch_pct, hit, total
    printf "line %.1f %d %d\nbranch %.1f %d %d\npoints %d %d %d\n", line_pct, lines_hit, lines, \
      branch_pct, branches_hit, branches, hit, total, bad > "/dev/stderr"
  }
' "$merged" "$merged_points" 2> "$dir/figures.txt"
rc=$?
cat "$dir/figures.txt" | grep -v -E "^(line|branch|points) " || true
[[ $rc -eq 0 ]] || fail_all "could not read $merged"

read -r _ line_pct lines_hit lines < <(grep "^line " "$dir/figures.txt")
read -r _ branch_pct branches_hit branches < <(grep "^branch " "$dir/figures.txt")
read -r _ points_hit points bad < <(grep "^points " "$dir/figures.txt")
[[ -n "${line_pct:-}" && -n "${branch_pct:-}" && -n "${points:-}" ]] || fail_all "no figures from $merged"

verilator_coverage --annotate "$dir/annotated" --annotate-points "$merged" > /dev/null 2>&1

status() {
  awk -v value="$1" -v target="$2" 'BEGIN { exit !(value >= target) }' && echo PASS || echo FAIL
}

exclusions_ok=$([[ "$bad" -eq 0 && $pragma_missing -eq 0 ]] && echo 1 || echo 0)
line_status=$(status "$line_pct" "$line_target")
branch_status=$(status "$branch_pct" "$branch_target")
[[ $exclusions_ok -eq 1 ]] || { line_status=FAIL; branch_status=FAIL; }
points_status=FAIL
[[ "$points" -gt 0 && "$points_hit" -eq "$points" ]] && points_status=PASS

record "$line_status coverage-lines ($line_pct% of $lines, target $line_target%)"
record "$branch_status coverage-branches ($branch_pct% of $branches, target $branch_target%)"
record "$points_status coverage-points ($points_hit of $points hit)"
[[ $line_status == PASS && $branch_status == PASS && $points_status == PASS ]]
