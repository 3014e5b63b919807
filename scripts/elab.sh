#!/usr/bin/env bash
# Read the design with the synthesis rules for hand-written logic

set -uo pipefail
cd "$(dirname "$0")/.."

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

for build in "$@"; do
  for top in "${tops[@]}"; do
    echo "elab: $top in $build"
    if ! make -s elab-one ELAB_TOP="$top" ELAB_BUILD="$build" 2>&1; then
      echo "elab: $top refused in $build"
      status=1
    fi
  done
done

[[ $status -eq 0 ]] && echo "elab: clean"
exit $status
