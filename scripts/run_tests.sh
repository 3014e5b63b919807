#!/usr/bin/env bash
# Run the unit tests in the simulator

set -uo pipefail
cd "$(dirname "$0")/.."

log_dir=${BUILD_DIR:-build}/test
known_file=dv/known_issues.txt
jobs=${JOBS:-$(nproc)}
mkdir -p "$log_dir"

# List every unit and build to run
cases=()
for unit in "$@"; do
  builds=(GftCfgDefault)
  if [[ -f dv/unit/$unit/builds ]]; then
    mapfile -t builds < <(grep -v '^#' "dv/unit/$unit/builds" | grep -v '^$')
  fi
  for build in "${builds[@]}"; do
    cases+=("$unit:$build")
  done
done

# Top-level tests, one line each: test name and build
if [[ -f dv/top/tests.txt ]]; then
  while read -r name build _; do
    [[ -z $name || $name == \#* ]] && continue
    cases+=("top/$name:${build:-GftCfgDefault}")
  done <dv/top/tests.txt
fi

if [[ ${#cases[@]} -eq 0 ]]; then
  echo "test: no unit tests found"
  exit 1
fi

# Start the longest cases first, from the run times in dv/test_times.txt, and a case not listed
# there ahead of them all
times_file=dv/test_times.txt
if [[ ! -f $times_file ]]; then
  echo "test: $times_file missing"
  exit 1
fi
mapfile -t ordered < <(printf '%s\n' "${cases[@]}" | awk '
  NR == FNR { if ($1 !~ /^#/ && NF >= 2) seconds[$1] = $2; next }
  { print (($1 in seconds) ? seconds[$1] : 1e9), NR, $1 }' "$times_file" - | sort -k1,1gr -k2,2n | cut -d' ' -f3)
if [[ ${#ordered[@]} -ne ${#cases[@]} ]]; then
  echo "test: ordering the cases lost some of them"
  exit 1
fi
cases=("${ordered[@]}")

# Run one case and classify it from its exit code and closing line
run_case() {
  local id=$1 unit=${1%%:*} build=${1##*:}
  local log rc tally begin
  begin=$(date +%s)
  if [[ $unit == top/* ]]; then
    log=$log_dir/top.${unit#top/}.${build}.log
    make -s top TEST="${unit#top/}" CFG="$build" SEED="${SEED:-1}" >"$log" 2>&1
    rc=$?
    unit=top
  else
    log=$log_dir/${unit}.${build}.log
    make -s unit U="$unit" CFG="$build" SEED="${SEED:-1}" >"$log" 2>&1
    rc=$?
  fi
  echo "$id $(($(date +%s) - begin))" >>"$log_dir/times.txt"
  tally=$(grep -E "^tb_${unit}: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  if [[ $rc -eq 0 && -n $tally && $tally =~ ", 0 failed"$ ]]; then
    echo "PASS $id ($tally)"
  elif [[ -z $tally ]]; then
    echo "FAIL $id (exit $rc, no closing line, see $log)"
  else
    echo "FAIL $id (exit $rc, $tally, see $log)"
  fi
}
export -f run_case
export log_dir

echo "test: ${#cases[@]} cases on $jobs jobs, the longest first"
rm -f "$log_dir/times.txt"
results=$(printf '%s\n' "${cases[@]}" | xargs -P "$jobs" -I{} bash -c 'run_case {}' | sort)
echo "$results"

# Tally, with listed known issues reported but not failing
passed=0
failed=0
known=0
while read -r verdict id _; do
  [[ -z $verdict ]] && continue
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  elif [[ -f $known_file ]] && grep -q "^$id " "$known_file"; then
    known=$((known + 1))
    echo "known issue: $id"
  else
    failed=$((failed + 1))
  fi
done <<<"$results"

# Every case must have left a verdict
missing=$((${#cases[@]} - passed - failed - known))
if ((missing != 0)); then
  echo "test: $missing cases left no verdict"
  failed=$((failed + missing))
fi

echo "test: $known failing cases are listed known issues"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
