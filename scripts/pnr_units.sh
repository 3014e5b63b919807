#!/usr/bin/env bash
# Lay out several units and fail if any one misses
#
# PNR_JOBS layouts run at once (one unless set), each on PNR_CORES threads.
# With PNR_EQUIV=1 each routed netlist is then proved equal to its RTL, and
# the result is added to the unit's line. The proof goes through the
# synthesized netlist of the layout, because the hold fixes in front of the
# registers can keep the search from pairing them with the RTL.

set -uo pipefail

results=build/pnr/results.txt
jobs=${PNR_JOBS:-1}
mkdir -p build/pnr/lines

if [[ $# -eq 0 ]]; then
  echo "pnr: no unit named"
  exit 2
fi

# Lay out one unit, prove it where asked, and write its line
lay_out() {
  local unit=$1
  local line status eq_status
  rm -f "build/pnr/lines/$unit"
  echo "== pnr $unit $(date -u +%H:%M:%S)"
  make --no-print-directory pnr U="$unit" >"build/pnr/$unit.log" 2>&1
  status=$?
  if [[ -f build/pnr/$unit/result.txt ]]; then
    line=$(cat "build/pnr/$unit/result.txt")
  else
    line="$unit FAIL exit $status, no result"
  fi

  # Prove the routed netlist against the RTL of the same build
  local netlist=build/pnr/$unit/final/$unit.v
  local synthesized=build/pnr/$unit/in/$unit.v
  if [[ ${PNR_EQUIV:-0} == 1 ]]; then
    if [[ -f $netlist ]]; then
      echo "== equiv $unit $(date -u +%H:%M:%S)"
      EQ_THREADS=${PNR_CORES:-2} EQ_VIA=$synthesized EQ_RUN=build/eq_routed/$unit \
        make --no-print-directory equiv U="$unit" CFG="${PNR_CFG:-GftCfgSmall}" \
        NETLIST="$netlist" HINTS="build/pnr/$unit/in/stages" >"build/pnr/$unit.eq.log" 2>&1
      eq_status=$?
    else
      eq_status=none
    fi
    line+=" equiv exit $eq_status"
  fi
  echo "$line" >"build/pnr/lines/$unit"
  echo "== $line"
}
export -f lay_out

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'lay_out {}'

# Collect the lines in the order given and judge them
fails=0
for unit in "$@"; do
  line=$(cat "build/pnr/lines/$unit" 2>/dev/null || echo "$unit FAIL, no line")
  echo "$line" >>"$results"
  if [[ $line != *" PASS"* ]] || { [[ ${PNR_EQUIV:-0} == 1 ]] && [[ $line != *" equiv exit 0" ]]; }; then
    fails=$((fails + 1))
    echo "pnr: FAIL $line"
  fi
done
echo "pnr: $fails of $# units failed, lines added to $results"
test $fails -eq 0
