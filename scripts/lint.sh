#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang

set -uo pipefail
cd "$(dirname "$0")/.."
source scripts/jobs.sh

file_list=rtl/gft.f
top=gft_switch
log_dir=${BUILD_DIR:-build}/lint

fresh_dirs "$log_dir"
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

# One job a tool, unit and build
new_jobs lint "$log_dir/jobs.tsv"
checks=()
for build in "$@"; do
  for unit in "${tops[@]}"; do
    checks+=("verilator $unit $build" "slang $unit $build")
    add_job "lint/verilator:$unit:$build" 1 - 1800 3600 "$log_dir/verilator.$unit.$build.log" \
      "verilator --lint-only --quiet -Wall -DGFT_SRAM_MACROS -DGFT_BUILD=$build lint/verilator.vlt -f $file_list --top-module $unit"
    add_job "lint/slang:$unit:$build" 1 - 1800 3600 "$log_dir/slang.$unit.$build.log" \
      "slang --quiet -DGFT_SRAM_MACROS -DGFT_BUILD=$build -f $file_list --top $unit"
  done
done
echo "lint: ${#checks[@]} checks"
schedule

# Print every check's output in a fixed order, and fail on any refusal or missing verdict
status=0
for check in "${checks[@]}"; do
  read -r tool unit build <<<"$check"
  cat "$log_dir/$tool.$unit.$build.log" 2>/dev/null
  read -r result rc _ <<<"$(job_result "lint/$tool:$unit:$build")"
  if [[ $result != PASS ]]; then
    name=Verilator
    [[ $tool == slang ]] && name=slang
    echo "lint: $name refused $unit in $build ($result, exit $rc)"
    status=1
  fi
done
write_times "$log_dir/times.txt"

if [[ $status -eq 0 ]]; then
  echo "lint: clean"
fi
exit $status
