#!/usr/bin/env bash
# Read the design with the synthesis rules for hand-written logic

set -uo pipefail
cd "$(dirname "$0")/.."
source scripts/jobs.sh

file_list=rtl/gft.f
status=0
mkdir -p build/elab

# Macro stubs are trusted black boxes, not design text
grep -v '^#' "$file_list" | grep -v '^$' | grep -v '_stubs.sv' >build/elab/design.f

if grep -q "gft_switch.sv" "$file_list"; then
  tops=(gft_switch)
else
  tops=()
  while read -r source; do
    tops+=("$(basename "$source" .sv)")
  done < <(grep -v '_pkg.sv' build/elab/design.f)
fi

new_jobs elab build/elab/jobs.tsv
for build in "$@"; do
  for top in "${tops[@]}"; do
    add_job "elab/$top:$build" 1 - 1800 3600 "build/elab/$top.$build.out" \
      "make -s elab-one ELAB_TOP=$top ELAB_BUILD=$build"
  done
done
echo "elab: $(grep -c . build/elab/jobs.tsv) reads"
schedule

for build in "$@"; do
  for top in "${tops[@]}"; do
    echo "elab: $top in $build"
    cat "build/elab/$top.$build.out" 2>/dev/null
    read -r result rc _ <<<"$(job_result "elab/$top:$build")"
    if [[ $result != PASS ]]; then
      echo "elab: $top refused in $build ($result, exit $rc)"
      status=1
    fi
  done
done
write_times build/elab/times.txt

[[ $status -eq 0 ]] && echo "elab: clean"
exit $status
