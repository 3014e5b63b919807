#!/usr/bin/env bash
# Lay out several units one after another
#
# With PNR_EQUIV=1 each routed netlist is then proved equal to its RTL,
# and the result is added to the unit's line. The proof goes through the
# synthesized netlist of the layout, because the hold fixes in front of the
# registers can keep the search from pairing them with the RTL.

set -uo pipefail

results=build/pnr/results.txt
mkdir -p build/pnr

# Run each unit in turn and keep going past a miss
for unit in "$@"; do
  echo "== pnr $unit $(date -u +%H:%M:%S)"
  make --no-print-directory pnr U="$unit" >"build/pnr/$unit.log" 2>&1
  status=$?
  tail -n 2 "build/pnr/$unit.log"
  if [[ -f build/pnr/$unit/result.txt ]]; then
    line=$(cat "build/pnr/$unit/result.txt")
  else
    line="$unit FAIL exit $status, no result"
  fi

  # Prove the routed netlist against the RTL of the same build
  netlist=build/pnr/$unit/final/$unit.v
  synthesized=build/pnr/$unit/in/$unit.v
  if [[ ${PNR_EQUIV:-0} == 1 && -f $netlist ]]; then
    echo "== equiv $unit $(date -u +%H:%M:%S)"
    EQ_VIA=$synthesized EQ_RUN=build/eq_routed/$unit make --no-print-directory equiv U="$unit" CFG=GftCfgSmall \
      NETLIST="$netlist" HINTS="build/pnr/$unit/in/stages" >"build/pnr/$unit.eq.log" 2>&1
    eq_status=$?
    tail -n 1 "build/pnr/$unit.eq.log"
    line+=" equiv exit $eq_status"
  fi
  echo "$line" >>"$results"
done
echo "== pnr done $(date -u +%H:%M:%S), results in $results"
