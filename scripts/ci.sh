#!/usr/bin/env bash
# Continuous integration checks, with the formal proofs beside the simulations

set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
formal_jobs=${FORMAL_JOBS:-$(((jobs + 3) / 4))}
log_dir=${BUILD_DIR:-build}/ci
rm -rf "$log_dir"
mkdir -p "$log_dir"
start=$(date +%s)

# Run one make target with a job count and keep its exit code and run time
run_target() {
  local target=$1 count=$2 begin rc
  begin=$(date +%s)
  JOBS=$count make -s "$target"
  rc=$?
  echo "$rc $(($(date +%s) - begin))" >"$log_dir/$target.result"
  echo "ci: make $target finished with exit code $rc after $(($(date +%s) - begin)) s"
  return "$rc"
}

# Start the proofs first. Most of their jobs hold one solver process for their whole run, so
# they take a quarter of the cores and leave the rest to the simulations.
echo "ci: make formal on $formal_jobs jobs beside the other targets, log in $log_dir/formal.log"
run_target formal "$formal_jobs" >"$log_dir/formal.log" 2>&1 &
formal_pid=$!

# Build the coverage testbench beside lint, elaboration and the first tests, on half the jobs
# to leave memory for the simulations
echo "ci: coverage build beside the other targets, log in $log_dir/coverage_build.log"
(COV_BUILD_ONLY=1 COV_BUILD_JOBS=$(((jobs + 1) / 2)) make -s coverage >"$log_dir/coverage_build.log" 2>&1) &
build_pid=$!

# Lint and elaborate side by side, then run the simulations on every core
echo "ci: make lint and make elab side by side"
run_target elab "$jobs" >"$log_dir/elab.log" 2>&1 &
elab_pid=$!
run_target lint "$jobs"
wait "$elab_pid"
cat "$log_dir/elab.log"
for target in test mutants; do
  echo "ci: make $target on $jobs jobs"
  run_target "$target" "$jobs"
done

# Run the coverage tests on the early build, which a failed build makes coverage repeat
wait "$build_pid"
cat "$log_dir/coverage_build.log"
echo "ci: make coverage on $jobs jobs"
COV_KEEP_BUILD=1 run_target coverage "$jobs"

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
