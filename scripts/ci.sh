#!/usr/bin/env bash
# Continuous integration checks

set -uo pipefail
cd "$(dirname "$0")/.."

targets=(lint elab test mutants coverage formal)
export JOBS=${JOBS:-$(nproc)}
log_dir=${BUILD_DIR:-build}/ci
rm -rf "$log_dir"
mkdir -p "$log_dir"
start=$(date +%s)

# Collect the jobs of every target into one schedule
plan=$log_dir/jobs.tsv
results=$log_dir/results.tsv
: >"$plan"
declare -A planned
for target in "${targets[@]}"; do
  if SCHED_PLAN=$plan make -s "$target" >"$log_dir/$target.plan.log" 2>&1; then
    planned[$target]=1
  else
    echo "ci: make $target could not list its jobs"
  fi
  cat "$log_dir/$target.plan.log"
done

# Run them all on JOBS cores, the longest chains of work first
echo "ci: running $(grep -c . "$plan") jobs on $JOBS cores, log of each in its target's folder"
python3 scripts/sched.py --jobs "$JOBS" --results "$results" "$plan" || echo "ci: the scheduler failed"

# Judge each target from the verdicts of its jobs
for target in "${targets[@]}"; do
  [[ -n ${planned[$target]:-} ]] || continue
  SCHED_RESULTS=$results make -s "$target" >"$log_dir/$target.log" 2>&1
  echo "$?" >"$log_dir/$target.rc"
  echo "ci: make $target finished with exit code $(cat "$log_dir/$target.rc"), log in $log_dir/$target.log"
  if [[ $(cat "$log_dir/$target.rc") == 0 ]]; then
    tail -n 3 "$log_dir/$target.log"
  else
    cat "$log_dir/$target.log"
  fi
done

# Tally every target with its share of the schedule; a target that left no verdict fails
failed=0
printf '%-10s %-7s %6s %8s %8s %12s\n' target result jobs 'start s' 'end s' 'processor s'
for target in "${targets[@]}"; do
  result=MISSING
  if [[ -f $log_dir/$target.rc ]]; then
    result=FAIL
    [[ $(cat "$log_dir/$target.rc") == 0 ]] && result=PASS
  fi
  [[ $result == PASS ]] || failed=$((failed + 1))
  awk -F'\t' -v target="$target" -v result="$result" '
    $2 == target {jobs++; cpu += $8; if ($3 != "SKIP") {if (!seen || $6 < first) first = $6; if ($6 + $7 > last) last = $6 + $7; seen = 1}}
    END {printf "%-10s %-7s %6d %8.0f %8.0f %12.0f\n", target, result, jobs, first, last, cpu}' "$results" 2>/dev/null ||
    printf '%-10s %-7s\n' "$target" "$result"
done
echo "ci: $failed of ${#targets[@]} targets failed, $(($(date +%s) - start)) s in all on $JOBS cores"
((failed == 0))
