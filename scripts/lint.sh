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

# Every waiver of Verilator needs a reason, a comment above it or above the waivers it follows
awk '/^\/\// {reason = 1; next} /^lint_off/ {if (!reason) {print "lint: waiver without a reason: " $0; bad = 1}; next}
  {reason = 0} END {exit bad}' lint/verilator.vlt || exit 1

# One job a tool, unit and build
new_jobs lint "$log_dir/jobs.tsv"
checks=()
for build in "$@"; do
  for unit in "${tops[@]}"; do
    checks+=("verilator $unit $build" "slang $unit $build")
    add_job "lint/verilator:$unit:$build" 1 - 1800 3600 "$log_dir/verilator.$unit.$build.log" \
      "verilator --lint-only --quiet -Wall -DGFT_SRAM_MACROS -DGFT_BUILD=$build lint/verilator.vlt -f $file_list --top-module $unit"
    add_job "lint/slang:$unit:$build" 1 - 1800 3600 "$log_dir/slang.$unit.$build.log" \
      "slang --quiet --threads 1 -DGFT_SRAM_MACROS -DGFT_BUILD=$build -f $file_list --top $unit"
  done
done
echo "lint: ${#checks[@]} checks"
schedule

# Print every check's output in a fixed order, and fail on any refusal, missing verdict or
# warning of slang that is not waived with a reason
status=0
for check in "${checks[@]}"; do
  read -r tool unit build <<<"$check"
  log=$log_dir/$tool.$unit.$build.log
  read -r result rc _ <<<"$(job_result "lint/$tool:$unit:$build")"
  if [[ $tool == verilator ]]; then
    cat "$log" 2>/dev/null
    if [[ $result != PASS ]]; then
      echo "lint: Verilator refused $unit in $build ($result, exit $rc)"
      status=1
    fi
  elif [[ $result != PASS ]] || ! python3 scripts/lint_filter.py lint/slang_waivers.txt "$log"; then
    echo "lint: slang refused $unit in $build ($result, exit $rc)"
    status=1
  fi
done
write_times "$log_dir/times.txt"

if [[ $status -eq 0 ]]; then
  echo "lint: clean"
fi
exit $status
