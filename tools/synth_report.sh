#!/usr/bin/env bash
# Summarize a whole-switch synthesis log and fail on a missed clock

set -uo pipefail

log=$1
status=$2

if [[ ! -f $log ]]; then
  echo "synth: log $log missing"
  exit 1
fi
if [[ $status -ne 0 ]]; then
  grep -E '^(ERROR|Error)' "$log" | head -n 20
  echo "synth: synthesis exited with $status, see $log"
  exit 1
fi

# The result note gives cells, area and the slack; the path note the latest path
result=$(grep -E '^Note: \[FLOW-040\]' "$log" | tail -n 1)
path=$(grep -E '^Note: \[FLOW-046\]' "$log" | tail -n 1)
if [[ -z $result ]]; then
  echo "synth: no result line in $log"
  exit 1
fi
echo "synth: ${result#Note: \[FLOW-040\] }"
if [[ -n $path ]]; then
  echo "synth: ${path#Note: \[FLOW-046\] }"
fi

if [[ $result == *"missed"* ]]; then
  echo "synth: FAIL, the clock is missed"
  exit 1
fi
echo "synth: PASS, the clock is met"
