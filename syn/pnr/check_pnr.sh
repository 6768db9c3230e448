#!/usr/bin/env bash
# Layout sign-off per unit: usage check_pnr.sh <layout build folder> <unit>...
set -u
build=$1
shift
status=0

# Value of a line "key [corner] value" in the sign-off report, or nothing
figure() {
  awk -v key="$1" -v corner="${2:-}" \
    '$1 == key && (corner == "" || $2 == corner) { print $NF }' "$signoff" 2>/dev/null | head -1
}

printf "%-15s %6s %9s %9s %8s %8s %4s %8s  %s\n" \
  unit cells setup_WC setup_BC hold_WC hold_BC drc unrouted result
for unit in "$@"; do
  signoff=$build/$unit/reports/asap7/$unit/base/6_signoff.rpt
  route_json=$build/$unit/logs/asap7/$unit/base/5_2_route.json
  problems=()

  cells=$(figure cells)
  setup_wc=$(figure setup_ws WC)
  setup_bc=$(figure setup_ws BC)
  hold_wc=$(figure hold_ws WC)
  hold_bc=$(figure hold_ws BC)
  unrouted=$(figure unrouted_nets)
  drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$route_json" 2>/dev/null | tail -1)

  [[ -f $signoff ]] || problems+=("no sign-off report")
  [[ -f $route_json ]] || problems+=("no route metrics")
  for name in cells setup_wc setup_bc hold_wc hold_bc unrouted drc; do
    value=${!name}
    if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      problems+=("$name missing")
      printf -v "$name" "%s" "-"
    fi
  done
  for name in setup_wc setup_bc hold_wc hold_bc; do
    value=${!name}
    [[ $value == - ]] && continue
    awk -v v="$value" 'BEGIN { exit !(v < 0) }' && problems+=("$name negative")
  done
  [[ $unrouted != - && $unrouted != 0 ]] && problems+=("unrouted nets")
  [[ $drc != - && $drc != 0 ]] && problems+=("DRC violations")

  if ((${#problems[@]} == 0)); then
    result=PASS
  else
    result="FAIL: ${problems[0]}"
    for problem in "${problems[@]:1}"; do
      result+=", $problem"
    done
    status=1
  fi
  printf "%-15s %6s %9s %9s %8s %8s %4s %8s  %s\n" \
    "$unit" "$cells" "$setup_wc" "$setup_bc" "$hold_wc" "$hold_bc" "$drc" "$unrouted" "$result"
done
exit $status
