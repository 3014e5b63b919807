#!/usr/bin/env bash
# Summarize one unit's layout and fail on any miss

set -uo pipefail

unit=$1
dir=$2
status=$3
summary=$dir/summary.log
route_json=$dir/flow/logs/ihp-sg13g2/$unit/base/5_2_route.json

fail() {
  echo "pnr: $unit FAIL, $1"
  echo "$unit FAIL $1" >"$dir/result.txt"
  exit 1
}

# Stop on a flow that did not finish
if [[ $status -ne 0 ]]; then
  grep -E '^(\[?ERROR|Error)' "$dir/flow.log" "$summary" 2>/dev/null | tail -n 10
  fail "the flow exited with $status, see $dir/flow.log"
fi

# Read the summary of the routed unit
value() {
  local found
  found=$(grep -E "^summary $1\$|^summary $1 " "$summary" | tail -n 1 | awk '{print $NF}')
  [[ -n $found ]] || fail "no '$1' line in $summary"
  echo "$found"
}
cells=$(value cells) || exit 1
macros=$(value macros) || exit 1
nets=$(value nets) || exit 1
unrouted=$(value unrouted) || exit 1
setup_slow=$(value "setup slow") || exit 1
setup_fast=$(value "setup fast") || exit 1
hold_slow=$(value "hold slow") || exit 1
hold_fast=$(value "hold fast") || exit 1
grid_vdd=$(value "grid VDD") || exit 1
grid_vss=$(value "grid VSS") || exit 1

# Take the router's violation count after its last pass
[[ -f $route_json ]] || fail "$route_json missing"
drc=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_json" 2>/dev/null)
[[ $drc =~ ^[0-9]+$ ]] || fail "no router violation count in $route_json"

synth=$(grep -E '^Note: \[FLOW-040\]' "$dir/synth.log" | tail -n 1 | grep -oE '^Note: \[FLOW-040\] [0-9,]+' | grep -oE '[0-9,]+$')
line="$unit cells $cells (synthesis ${synth:-?}) macros $macros nets $nets unrouted $unrouted drc $drc"
line+=" setup slow $setup_slow fast $setup_fast hold slow $hold_slow fast $hold_fast"

# Judge the result
misses=()
[[ $unrouted -eq 0 ]] || misses+=("$unrouted nets unrouted")
[[ $drc -eq 0 ]] || misses+=("$drc router violations")
[[ $grid_vdd == 1 && $grid_vss == 1 ]] || misses+=("supply grid not connected")
for pair in "setup slow:$setup_slow" "setup fast:$setup_fast" "hold slow:$hold_slow" "hold fast:$hold_fast"; do
  slack=${pair#*:}
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    misses+=("${pair%%:*} slack $slack")
  fi
done

echo "pnr: $line"
if [[ ${#misses[@]} -gt 0 ]]; then
  echo "$line FAIL" >"$dir/result.txt"
  echo "pnr: $unit FAIL, $(IFS=,; echo "${misses[*]}")"
  exit 1
fi
echo "$line PASS" >"$dir/result.txt"
echo "pnr: $unit PASS"
