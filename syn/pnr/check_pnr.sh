#!/usr/bin/env bash
# Layout sign-off per block: check_pnr.sh <layout build folder> <block>...
set -u
build=$1
shift
status=0
number='^-?[0-9]+(\.[0-9]+)?$'

printf "%-21s %6s %6s %9s %9s %9s %8s %8s %5s %8s  %s\n" \
  block cells macros area_um2 setup_WC setup_BC hold_WC hold_BC drc unrouted result
for block in "$@"; do
  signoff=$build/$block/reports/asap7/$block/base/6_signoff.rpt
  route_json=$build/$block/logs/asap7/$block/base/5_2_route.json
  problems=()
  unset -v cells macros die_area setup_ws_WC setup_ws_BC hold_ws_WC hold_ws_BC unrouted_nets
  drc=""

  # Every line of the sign-off report must be one of the known figures
  if [[ -f $signoff ]]; then
    while read -r key first second extra; do
      if [[ -n ${extra:-} ]]; then
        problems+=("unparsed line '$key $first $second $extra'")
      elif [[ $key =~ ^(setup_ws|hold_ws)$ && $first =~ ^(WC|BC)$ && -n ${second:-} ]]; then
        printf -v "${key}_$first" "%s" "$second"
      elif [[ $key =~ ^(cells|macros|die_area|unrouted_nets)$ && -n ${first:-} && -z ${second:-} ]]; then
        printf -v "$key" "%s" "$first"
      else
        problems+=("unparsed line '$key ${first:-} ${second:-}'")
      fi
    done < "$signoff"
  else
    problems+=("no sign-off report")
  fi
  if [[ -f $route_json ]]; then
    drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$route_json" | tail -1)
  else
    problems+=("no route metrics")
  fi

  for name in cells macros die_area setup_ws_WC setup_ws_BC hold_ws_WC hold_ws_BC drc unrouted_nets; do
    if ! [[ ${!name:-} =~ $number ]]; then
      problems+=("$name missing")
      printf -v "$name" "%s" "-"
    fi
  done
  for name in setup_ws_WC setup_ws_BC hold_ws_WC hold_ws_BC; do
    value=${!name}
    [[ $value == - ]] && continue
    awk -v v="$value" 'BEGIN { exit !(v < 0) }' && problems+=("$name negative")
  done
  [[ $unrouted_nets != - && $unrouted_nets != 0 ]] && problems+=("unrouted nets")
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
  printf "%-21s %6s %6s %9s %9s %9s %8s %8s %5s %8s  %s\n" "$block" "$cells" "$macros" \
    "$die_area" "$setup_ws_WC" "$setup_ws_BC" "$hold_ws_WC" "$hold_ws_BC" "$drc" "$unrouted_nets" "$result"
done
exit $status
