#!/usr/bin/env bash
# Continuous integration checks

set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
formal_jobs=${FORMAL_JOBS:-$(((jobs + 3) / 4))}
cov_build_jobs=${COV_BUILD_JOBS:-$(((jobs + 1) / 2))}
cov_jobs=${COV_JOBS:-$(((jobs + 1) / 2))}
log_dir=${BUILD_DIR:-build}/ci
rm -rf "$log_dir"
mkdir -p "$log_dir"
start=$(date +%s)

# Run each simulation on one thread, since the targets below already keep every core busy
export SIM_THREADS=${SIM_THREADS:-1}

# Run one make target with a job count and keep its exit code and run time
run_target() {
  local target=$1 count=$2 begin rc
  shift 2
  begin=$(date +%s)
  JOBS=$count "$@" make -s "$target"
  rc=$?
  echo "$rc $(($(date +%s) - begin))" >"$log_dir/$target.result"
  echo "ci: make $target finished with exit code $rc after $(($(date +%s) - begin)) s"
  return "$rc"
}

# Start the proofs and the coverage build first, and run every simulation at a lower priority. A
# proof job is one solver process and the build waits on its largest file, so neither may be
# starved by the many simulations. The build sits between the two, so that on two cores the
# tests still get a share of the core that the proofs leave.
echo "ci: make formal on $formal_jobs jobs, log in $log_dir/formal.log"
run_target formal "$formal_jobs" >"$log_dir/formal.log" 2>&1 &
formal_pid=$!

# Build the coverage testbench on half the jobs, then run its tests on half the jobs beside
# make test, which coverage.sh does at the lower priority
echo "ci: make coverage, building on $cov_build_jobs jobs and testing on $cov_jobs, log in $log_dir/coverage.log"
COV_BUILD_NICE=5 COV_BUILD_JOBS=$cov_build_jobs COV_JOBS=$cov_jobs run_target coverage "$jobs" >"$log_dir/coverage.log" 2>&1 &
coverage_pid=$!

# Lint and elaborate side by side, then run the simulations on every job
echo "ci: make lint and make elab side by side"
run_target elab "$jobs" >"$log_dir/elab.log" 2>&1 &
elab_pid=$!
run_target lint "$jobs"
wait "$elab_pid"
cat "$log_dir/elab.log"
for target in test mutants; do
  echo "ci: make $target on $jobs jobs"
  run_target "$target" "$jobs" nice -n 10
done

echo "ci: waiting for make coverage"
wait "$coverage_pid"
cat "$log_dir/coverage.log"

echo "ci: waiting for make formal"
wait "$formal_pid"
cat "$log_dir/formal.log"

# Tally every target; a target that left no verdict fails
failed=0
printf '%-10s %-6s %8s\n' target result seconds
for target in lint elab test mutants coverage formal; do
  if [[ ! -f $log_dir/$target.result ]]; then
    printf '%-10s %-6s %8s\n' "$target" MISSING -
    failed=$((failed + 1))
    continue
  fi
  read -r rc seconds <"$log_dir/$target.result"
  if [[ $rc == 0 ]]; then
    printf '%-10s %-6s %8s\n' "$target" PASS "$seconds"
  else
    printf '%-10s %-6s %8s\n' "$target" FAIL "$seconds"
    failed=$((failed + 1))
  fi
done
echo "ci: $failed of 6 targets failed, $(($(date +%s) - start)) s in all"
((failed == 0))
