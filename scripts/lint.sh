#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang

set -uo pipefail
cd "$(dirname "$0")/.."

file_list=rtl/gft.f
top=gft_switch
status=0

if [[ ! -f $file_list ]]; then
  echo "lint: $file_list missing"
  exit 1
fi

# Lint the top when it exists, else each module on its own
mapfile -t sources < <(grep -v '^#' "$file_list" | grep -v '^$')
if grep -q "gft_switch.sv" "$file_list"; then
  tops=("$top")
else
  tops=()
  for source in "${sources[@]}"; do
    case $source in
      *_pkg.sv | *_stubs.sv) ;;
      *) tops+=("$(basename "$source" .sv)") ;;
    esac
  done
fi

for build in "$@"; do
  for unit in "${tops[@]}"; do
    echo "lint: $unit in $build"
    if ! verilator --lint-only --quiet -Wall -DGFT_SRAM_MACROS -DGFT_BUILD="$build" \
      lint/verilator.vlt -f "$file_list" --top-module "$unit" 2>&1; then
      echo "lint: Verilator refused $unit in $build"
      status=1
    fi
    if ! slang --quiet -DGFT_SRAM_MACROS -DGFT_BUILD="$build" -f "$file_list" \
      --top "$unit" 2>&1; then
      echo "lint: slang refused $unit in $build"
      status=1
    fi
  done
done

if [[ $status -eq 0 ]]; then
  echo "lint: clean"
fi
exit $status
