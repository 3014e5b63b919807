#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang

set -uo pipefail
cd "$(dirname "$0")/.."

file_list=rtl/gft.f
top=gft_switch
jobs=${JOBS:-$(nproc)}
log_dir=${BUILD_DIR:-build}/lint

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

# Run one tool on one unit and build, and leave its output and verdict in the log folder
lint_one() {
  local tool=$1 unit=$2 build=$3 log rc
  log=$log_dir/$tool.$unit.$build
  if [[ $tool == verilator ]]; then
    verilator --lint-only --quiet -Wall -DGFT_SRAM_MACROS -DGFT_BUILD="$build" \
      lint/verilator.vlt -f "$file_list" --top-module "$unit" >"$log.log" 2>&1
  else
    slang --quiet -DGFT_SRAM_MACROS -DGFT_BUILD="$build" -f "$file_list" \
      --top "$unit" >"$log.log" 2>&1
  fi
  rc=$?
  echo "$rc" >"$log.rc"
  echo "lint: $tool finished $unit in $build"
}
export -f lint_one
export log_dir file_list

rm -rf "$log_dir"
mkdir -p "$log_dir"
checks=()
for build in "$@"; do
  for unit in "${tops[@]}"; do
    checks+=("verilator $unit $build" "slang $unit $build")
  done
done
echo "lint: ${#checks[@]} checks, $jobs at a time"
printf '%s\n' "${checks[@]}" | xargs -P "$jobs" -L 1 bash -c 'lint_one "$@"' lint_one

# Print every check's output in a fixed order, and fail on any refusal or missing verdict
status=0
for check in "${checks[@]}"; do
  read -r tool unit build <<<"$check"
  log=$log_dir/$tool.$unit.$build
  cat "$log.log" 2>/dev/null
  if [[ ! -f $log.rc || $(cat "$log.rc") != 0 ]]; then
    name=Verilator
    [[ $tool == slang ]] && name=slang
    echo "lint: $name refused $unit in $build"
    status=1
  fi
done

if [[ $status -eq 0 ]]; then
  echo "lint: clean"
fi
exit $status
