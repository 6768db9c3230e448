#!/usr/bin/env bash
# Equivalence run of one mutation table row with eqy
#
#   equiv.sh ID [BUILD_DIR]
#
# The unit file of the tree is the gold design and the same file with the row
# applied is the gate. The run passes only when eqy proves every partition.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
id=${1:?row id}
dir=${2:-/tmp/build_mut}/equiv/$id

row_field() {
  awk -F'\t' -v id="$id" -v n="$1" '$1 == id { print $n }' "$table"
}

unit=$(row_field 2)
file=$(row_field 3)
line=$(row_field 4)
old=$(row_field 7)
new=$(row_field 8)
[[ -n "$unit" ]] || { echo "no row $id in the table" >&2; exit 2; }

# Sources and top of each unit that has an equivalence setup. A unit with an
# interface or unpacked array port is wrapped, because a top port must be plain.
rtl=$root/rtl
wrap=$root/dv/mutants/eqy
case $unit in
  fa_route_table)
    sources="$rtl/fa_pkg.sv $rtl/fa_table_if.sv $rtl/fa_sram_sp.sv UNIT $wrap/fa_route_table_wrap.sv"
    top=fa_route_table_wrap
    ;;
  fa_mgmt_errors)
    sources="$rtl/fa_pkg.sv UNIT $wrap/fa_mgmt_errors_wrap.sv"
    top=fa_mgmt_errors_wrap
    ;;
  *)
    echo "no equivalence setup for $unit" >&2
    exit 2
    ;;
esac

rm -rf "$dir"
mkdir -p "$dir"

# Gold and gate copies of the unit file
cp "$root/$file" "$dir/gold.sv"
actual=$(sed -n "${line}p" "$dir/gold.sv")
actual=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<< "$actual")
[[ "$actual" == "$old" ]] || { echo "$id: line gone" >&2; exit 1; }
NEW_TEXT=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
  "$dir/gold.sv" > "$dir/gate.sv"
diff "$dir/gold.sv" "$dir/gate.sv" > "$dir/mutant.diff" && { echo "$id: mutant does not change the file" >&2; exit 1; }

# An out-of-range part-select is an error in slang and a warning in the
# simulator, so it is read as a warning here as well
design() {
  cat << EOF
read_verilog -lib $root/syn/fakeram7_2048x39.v
read_slang -Wno-error=range-oob ${sources/UNIT/$dir/$1.sv} --top $top
prep -top $top
flatten
EOF
}

{
  echo "[gold]"
  design gold
  echo
  echo "[gate]"
  design gate
  cat << EOF

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
EOF
} > "$dir/$id.eqy"

cd "$dir"
if eqy -f "$id.eqy" > eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "$id: equivalent ($(grep -c "Proved equivalence of partition" eqy.log) partitions proved), log $dir/eqy.log"
else
  tail -5 eqy.log
  echo "$id: not proved equivalent, log $dir/eqy.log"
  exit 1
fi
