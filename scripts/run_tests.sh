#!/usr/bin/env bash
# Run the unit tests and top-level tests in the simulator

set -uo pipefail
cd "$(dirname "$0")/.."
source scripts/jobs.sh

log_dir=${BUILD_DIR:-build}/test
known_file=dv/known_issues.txt
seed=${SEED:-1}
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

# Run a case listed twice once
mapfile -t cases < <(printf '%s\n' "${cases[@]}" | awk '!seen[$0]++')

# Keep only the cases that CASES matches, on request
if [[ -n ${CASES:-} ]]; then
  mapfile -t cases < <(printf '%s\n' "${cases[@]}" | grep -E -- "$CASES")
  echo "test: only the cases that match $CASES"
fi

if [[ ${#cases[@]} -eq 0 ]]; then
  echo "test: no cases found"
  exit 1
fi

# Build the reference model once, then one job a case
new_jobs test "$log_dir/jobs.tsv"
add_job build/model 1 - 1800 3600 "$log_dir/model.log" "make -s -B model-lib"
declare -A logs
for id in "${cases[@]}"; do
  unit=${id%%:*}
  build=${id##*:}
  if [[ $unit == top/* ]]; then
    logs[$id]=$log_dir/top.${unit#top/}.$build.log
    add_job "$id" 1 build/model "$sim_cpu_limit" "$sim_wall_limit" "${logs[$id]}" \
      "make -s top TEST=${unit#top/} CFG=$build SEED=$seed"
  else
    logs[$id]=$log_dir/$unit.$build.log
    add_job "$id" 1 - "$sim_cpu_limit" "$sim_wall_limit" "${logs[$id]}" "make -s unit U=$unit CFG=$build SEED=$seed"
  fi
done
echo "test: ${#cases[@]} cases"
schedule

# Classify each case from its exit code and closing line
passed=0
failed=0
known=0
read -r status _ <<<"$(job_result build/model)"
if [[ $status != PASS ]]; then
  echo "test: the reference model did not build ($status), see $log_dir/model.log"
  failed=$((failed + 1))
fi
for id in $(printf '%s\n' "${cases[@]}" | sort); do
  unit=${id%%:*}
  [[ $unit == top/* ]] && unit=top
  read -r status rc _ <<<"$(job_result "$id")"
  tally=$(grep -E "^tb_${unit}: [0-9]+ passed, [0-9]+ failed$" "${logs[$id]}" 2>/dev/null | tail -n 1)
  if [[ $status == PASS && $tally =~ ", 0 failed"$ ]]; then
    echo "PASS $id ($tally)"
    passed=$((passed + 1))
    continue
  fi
  echo "FAIL $id ($status, exit $rc${tally:+, $tally}, see ${logs[$id]})"
  if [[ -f $known_file ]] && grep -q "^$id " "$known_file"; then
    echo "known issue: $id"
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done
write_times "$log_dir/times.txt"

echo "test: $known failing cases are listed known issues"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
