#!/usr/bin/env bash
# Lay out several units one after another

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
    cat "build/pnr/$unit/result.txt" >>"$results"
  else
    echo "$unit FAIL exit $status, no result" >>"$results"
  fi
done
echo "== pnr done $(date -u +%H:%M:%S), results in $results"
