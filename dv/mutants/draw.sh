#!/usr/bin/env bash
# Draws one-line RTL faults into the mutation table
#
#   draw.sh [SEED]   add rows until the table holds 15 control and 15 data rows
#   draw.sh -l       list every fault that the operators give
set -euo pipefail
export LC_ALL=C
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
per_kind=15
seed=${1:-fa-mutants-1}
# FA_DRAW_UNITS limits a draw to the named unit files, for rows redrawn after
# their lines left the tree
units=${FA_DRAW_UNITS:-$(ls rtl/fa_*.sv | grep -Ev '/fa_(pkg|router|sram_sp)\.sv$|_(if|chk)\.sv$')}

# Seeded byte stream, so that a draw can be repeated
stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -md sha256 < /dev/zero 2> /dev/null
}

# Faults: file, line, kind, operator, old text, new text. A fault sits on the
# driving side of a statement (a condition, a return or the right side of an
# assignment), because one on the left side mostly leaves a net undriven.
faults() {
  awk '
    BEGIN {
      n = split("eq ne and or le lt gt ge add sub zero one not inv bor band", name)
      split("== != && || <= < > >= + - 1'"'"'b0 1'"'"'b1 ! ~ | &", from)
      split("!= == || && < <= >= > - + 1'"'"'b1 1'"'"'b0 _ _ & |", to)
      # Context of each token, so that == is not read inside <=, & inside && and so on
      split("[=!<>],= ,=  &,& |,| <,= <,[<=] [>=-],[>=] >,= [+],[+:=] -,[->:=] " \
            "[0-9A-Za-z_'"'"'],[0-9_] [0-9A-Za-z_'"'"'],[0-9_] ,=  [\\^],[&|^] [|~],[|=>-] [&~],[&=]", context, " ")
    }
    function trim(s) { gsub(/^[ \t]+|[ \t]+$/, "", s); return s }
    function kind_of(s) {
      return s ~ /valid|ready|take|grant|accept|enable|_en|live|cred|mark|bubble|full|empty|push|pop|busy|pend|done|start|mask|tok|hold|hit|head|occ|sel|clear|refused|release|free|lock|state|rr_|_ok/ ? "control" : "data"
    }
    function emit(op, text) { printf "%s\t%d\t%s\t%s\t%s\t%s\n", FILENAME, FNR, kind, op, trim($0), trim(text) }
    {
      code = $0
      sub(/[ \t]*\/\/.*/, "", code)
      if (code ~ /^[ \t]*function[ \t]/) { function_name = code; sub(/[ \t]*\(.*/, "", function_name) }
      if (code ~ /[$"`]/ || code ~ /^[ \t]*(logic|input|output|localparam|parameter|typedef|function|for|always)[ (\t]/) next
      if (match(code, /^[ \t]*(end[ \t]+)?(else[ \t]+)?(if|case)[ \t]*\(/)) { kind = "control"; at = RLENGTH }
      else if (match(code, /^[ \t]*return[ \t]/)) { kind = kind_of(function_name); at = RLENGTH }
      else if (match(code, /^[ \t]*(assign[ \t]+)?[A-Za-z_][A-Za-z0-9_.]*(\[[^]=]*\])*[ \t]*(<=|=|\+=)[^=]/)) {
        target = substr(code, 1, RLENGTH)
        at = RLENGTH - 1
        kind = kind_of(target)
      } else next
      for (k = 1; k <= n; k++) {
        split(context[k], around, ",")
        len = length(from[k])
        for (p = at + 1; p <= length(code) - len + 1; p++) {
          before = substr(code, p - 1, 1); after = substr(code, p + len, 1)
          if (substr(code, p, len) != from[k]) continue
          if (around[1] != "" && before ~ "^" around[1] "$") continue
          if (around[2] != "" && after ~ "^" around[2] "$") continue
          emit(name[k], substr(code, 1, p - 1) (to[k] == "_" ? "" : to[k]) substr(code, p + len) substr($0, length(code) + 1))
        }
      }
      for (p = at + 1; match(substr(code, p), /\[[a-z][a-z0-9_]*\]/); p += RSTART + RLENGTH - 1)
        emit("idx", substr(code, 1, p + RSTART + RLENGTH - 3) "+1" substr(code, p + RSTART + RLENGTH - 2) substr($0, length(code) + 1))
    }' $units
}

if [[ "${1:-}" == -l ]]; then
  faults
  exit 0
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
faults > "$work/faults"

# Live rows of each kind, and every line already drawn, removed rows included
read -r control data next < <(awk -F'\t' '
  { removed = sub(/^# removed \([a-z-]+\): /, "") }
  /^M[0-9]/ { n = substr($1, 2) + 0; if (n > last) last = n; if (!removed) count[$5]++ }
  END { print count["control"] + 0, count["data"] + 0, last + 1 }' "$table")
awk -F'\t' '{ sub(/^# removed \([a-z-]+\): /, "") } /^M[0-9]/ { print $3 "\t" $7 }' "$table" > "$work/taken"

# One shuffle of every candidate line across the units, walked in order
cut -f1-3,5 "$work/faults" | sort -u -t$'\t' -k1,1 -k2,2n |
  shuf --random-source=<(stream "$seed") |
  awk -F'\t' -v control="$control" -v data="$data" -v per_kind="$per_kind" '
    FNR == NR { taken[$1 "\t" $2] = 1; next }
    !(($1 "\t" $4) in taken) && (($3 == "control") ? control++ : data++) < per_kind' "$work/taken" - > "$work/lines"
[[ -s "$work/lines" ]] || { echo "$table already holds $per_kind rows of each kind"; exit 0; }

echo "# draw with seed $seed from $(git rev-parse --short HEAD)" >> "$table"
while IFS=$'\t' read -r file line kind _; do
  grep -P "^\Q$file\E\t$line\t" "$work/faults" > "$work/line"
  op=$(cut -f4 "$work/line" | sort -u | shuf -n 1 --random-source=<(stream "$seed:$file:$line:op"))
  IFS=$'\t' read -r _ _ _ _ old new < <(awk -F'\t' -v op="$op" '$4 == op' "$work/line" |
    shuf -n 1 --random-source=<(stream "$seed:$file:$line:at"))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\t-\n' $((next++)) "$(basename "$file" .sv)" "$file" "$line" "$kind" "$op" "$old" "$new" >> "$table"
done < "$work/lines"
echo "rows added to $table, set each one's test before it runs"
