#!/usr/bin/env bash
# Draws the one-line RTL faults of the mutation table
#
#   draw.sh                      draw the table, or top it up to 15 control and 15 data rows
#   draw.sh --candidates         list every fault that the operator list gives
#   draw.sh --remove ID REASON   take a row out (REASON is no-build or line-gone)
set -euo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

seed=fa-mutants-1
table=dv/mutants/mutants.tsv
per_kind=15

# Unit files. fa_sram_sp.sv is left out because the shipped table size
# elaborates only its macro instance, so its behavioural array never runs.
units=$(ls rtl/fa_*.sv | grep -v -e '/fa_pkg\.sv$' -e '_if\.sv$' -e '_chk\.sv$' \
  -e '/fa_router\.sv$' -e '/fa_sram_sp\.sv$')

# Seeded byte stream for shuf, so that every draw can be repeated
stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -md sha256 < /dev/zero 2> /dev/null
}

# Test expected to catch a fault, by unit. The allocator and the crossbar have
# their own bench, and so do the route unit and its table.
default_test() {
  case $1 in
    fa_mc_alloc | fa_crossbar) echo mc_alloc.eligibility.1 ;;
    fa_route_unit | fa_route_table) echo route_unit.rules.1 ;;
    *) echo router.random_traffic.1 ;;
  esac
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# shellcheck disable=SC2086
awk -f dv/mutants/candidates.awk $units > "$work/faults.tsv"

if [[ "${1:-}" == --candidates ]]; then
  cat "$work/faults.tsv"
  exit 0
fi

# Row removal, allowed for a row that does not build or whose line is gone
if [[ "${1:-}" == --remove ]]; then
  id=${2:?row id}
  reason=${3:?reason}
  [[ "$reason" == no-build || "$reason" == line-gone ]] || {
    echo "a row leaves the table only for no-build or line-gone" >&2
    exit 1
  }
  grep -q "^$id	" "$table" || { echo "no row $id" >&2; exit 1; }
  awk -v id="$id" -v reason="$reason" -F'\t' \
    '$1 == id { print "# removed (" reason "): " $0; next } { print }' "$table" > "$work/table"
  cp "$work/table" "$table"
  echo "$id removed ($reason); run draw.sh to add a row in its place"
  exit 0
fi

# Rows already drawn, including removed ones, keyed by file and old text
declare -A taken unit_rows kind_rows
last_id=0
if [[ -f "$table" ]]; then
  while IFS=$'\t' read -r id unit file _ kind _ old _; do
    removed=0
    if [[ "$id" == "# removed ("* ]]; then
      id=${id#*: }
      removed=1
    elif [[ "$id" == \#* || -z "$id" ]]; then
      continue
    fi
    taken["$file	$old"]=1
    number=$((10#${id#M}))
    ((number > last_id)) && last_id=$number
    if ((!removed)); then
      unit_rows[$unit]=$((${unit_rows[$unit]:-0} + 1))
      kind_rows[$kind]=$((${kind_rows[$kind]:-0} + 1))
    fi
  done < "$table"
fi

# One shuffle of every candidate line across the units
cut -f1-3,5 "$work/faults.tsv" | sort -u -t$'\t' -k1,1 -k2,2n > "$work/lines.tsv"
shuf --random-source=<(stream "$seed") "$work/lines.tsv" > "$work/shuffled.tsv"

# Walk the shuffle in rounds: a unit gets its n-th row only in round n, so the
# rows spread over the units before any unit gets more
: > "$work/picked.tsv"
for round in $(seq 1 $((2 * per_kind))); do
  while IFS=$'\t' read -r file line kind old; do
    unit=$(basename "$file" .sv)
    [[ -n "${taken["$file	$old"]:-}" ]] && continue
    ((${kind_rows[$kind]:-0} < per_kind)) || continue
    ((${unit_rows[$unit]:-0} < round)) || continue
    taken["$file	$old"]=1
    unit_rows[$unit]=$((${unit_rows[$unit]:-0} + 1))
    kind_rows[$kind]=$((${kind_rows[$kind]:-0} + 1))
    printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$unit" >> "$work/picked.tsv"
  done < "$work/shuffled.tsv"
  ((${kind_rows[control]:-0} >= per_kind && ${kind_rows[data]:-0} >= per_kind)) && break
done

if [[ ! -s "$work/picked.tsv" ]]; then
  echo "table is full: ${kind_rows[control]:-0} control and ${kind_rows[data]:-0} data rows"
  exit 0
fi

# Header of a new table
if [[ ! -f "$table" ]]; then
  cat > "$table" << EOF
# Mutation table. Every row is a deliberate test bug: run.sh applies it to a
# copy of the tree and never to rtl/. The table is kept before any run, a row
# leaves it only when it does not build or its line is gone, and a later draw
# only adds rows.
#
# Draws are made by dv/mutants/draw.sh from the candidates of
# dv/mutants/candidates.awk, with
#   shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:SEED -nosalt -md sha256 </dev/zero)
# over all candidate lines, and the same stream with SEED:file:line:op and
# SEED:file:line:at to pick the operator and the place of each fault.
# Operators (name: old to new): eq == to !=, ne != to ==, and && to ||,
# or || to &&, le <= to <, lt < to <=, gt > to >=, ge >= to >, add + to -,
# sub - to +, zero 1'b0 to 1'b1, one 1'b1 to 1'b0, not ! removed, inv ~
# removed, bor | to &, band & to |, idx [i] to [i+1]. They apply to a condition
# or to the right side of an assignment.
#
# draw.sh puts a default test of the unit in the test column, which is then set
# by hand, before any run, to the listed test expected to catch the fault. The
# result column is filled in from run.sh once the rows have run.
#
# id	unit	file	line	kind	operator	old	new	test	result
EOF
fi
revision=$(git rev-parse --short HEAD 2> /dev/null || echo "an unknown revision")
git diff --quiet HEAD -- rtl 2> /dev/null || revision="$revision with local RTL changes"
echo "# draw with seed $seed from $revision" >> "$table"

# Fault of each picked line: an operator, then one of its places
while IFS=$'\t' read -r file line kind unit; do
  grep -P "^\Q$file\E\t$line\t" "$work/faults.tsv" > "$work/line_faults.tsv"
  op=$(cut -f4 "$work/line_faults.tsv" | sort -u |
    shuf -n 1 --random-source=<(stream "$seed:$file:$line:op"))
  fault=$(awk -F'\t' -v op="$op" '$4 == op' "$work/line_faults.tsv" |
    shuf -n 1 --random-source=<(stream "$seed:$file:$line:at"))
  last_id=$((last_id + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$last_id" "$unit" "$file" "$line" "$kind" "$op" \
    "$(cut -f5 <<< "$fault")" "$(cut -f6 <<< "$fault")" "$(default_test "$unit")" >> "$table"
done < "$work/picked.tsv"

echo "$table: ${kind_rows[control]:-0} control and ${kind_rows[data]:-0} data rows"
