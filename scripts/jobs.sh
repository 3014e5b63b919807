# Job lists of the checks, sourced by the target scripts

# Limits of one simulation process and of its job
sim_cpu_limit=${SIM_CPU_LIMIT:-1800}
sim_wall_limit=${SIM_WALL_LIMIT:-5400}

# Empty the given folders, except when only the verdicts are judged
fresh_dirs() {
  if [[ -z ${SCHED_RESULTS:-} ]]; then
    rm -rf "$@"
  fi
  mkdir -p "$@"
}

# Start an empty job list for a target
new_jobs() {
  target=$1
  job_file=$2
  mkdir -p "$(dirname "$job_file")"
  : >"$job_file"
}

# Add one job: name, slots, jobs it waits on, processor and wall-clock limits in seconds, log, command
add_job() {
  local name=$1 IFS=$'\t'
  shift
  printf '%s\t%s\t%s\n' "$name" "$target" "$*" >>"$job_file"
}

# Hand the list to the schedule of make ci, or run it here, and set results to the verdicts
schedule() {
  if [[ -n ${SCHED_PLAN:-} ]]; then
    cat "$job_file" >>"$SCHED_PLAN"
    echo "$target: $(grep -c . "$job_file") jobs handed to the schedule"
    exit 0
  fi
  if [[ -n ${SCHED_RESULTS:-} ]]; then
    results=$SCHED_RESULTS
  else
    results=${job_file%.*}.results
    rm -f "$results"
    python3 scripts/sched.py --results "$results" "$job_file" || {
      echo "$target: the scheduler failed"
      exit 1
    }
  fi
  [[ -f $results ]] || {
    echo "$target: no results in $results"
    exit 1
  }
}

# Status, exit code and processor time of one job, MISSING when it left no verdict
job_result() {
  awk -F'\t' -v name="$1" '$1 == name {print $3, $4, $8; found = 1} END {if (!found) print "MISSING - 0"}' "$results"
}

# Write the processor time of every job of the target, for make test-times
write_times() {
  awk -F'\t' -v target="$target" '$2 == target && $3 != "SKIP" {printf "%s %.0f\n", $1, $8}' "$results" >"$1"
}
