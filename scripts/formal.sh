#!/usr/bin/env bash
# Run every formal job and fail on any failed, errored or undecided proof

set -euo pipefail
cd "$(dirname "$0")/.."

job_list=${1:-dv/formal/jobs.txt}
known_file=dv/formal/known_issues.txt
out_dir=${BUILD_DIR:-build}/formal
job_timeout=${FORMAL_TIMEOUT:-3600}
cpu_limit=${FORMAL_CPU_LIMIT:-1800}
jobs=${JOBS:-$(nproc)}

# Refuse to run without the tools every job needs
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool missing"
    exit 1
  fi
done

if [[ ! -f $job_list ]]; then
  echo "formal: $job_list missing"
  exit 1
fi

# Read the job list: name, job file and task on each line
names=()
files=()
tasks=()
while read -r name file task _; do
  [[ -z $name || $name == \#* ]] && continue
  if [[ -z ${task:-} || ! -f $file ]]; then
    echo "formal: bad line or missing job file for $name"
    exit 1
  fi
  names+=("$name")
  files+=("$file")
  tasks+=("$task")
done <"$job_list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "formal: no jobs in $job_list"
  exit 1
fi

mkdir -p "$out_dir"

# Run one job and write its status and run time beside its folder
run_job() {
  local name=$1 file=$2 task=$3
  local dir=$out_dir/$name start rc status
  start=$(date +%s)
  rc=0
  # Bound each process by its processor time, so that a busy machine slows a job but does not
  # fail it, and keep a far wall-clock bound for a job that hangs
  (
    ulimit -t "$cpu_limit"
    TMPDIR=/tmp timeout "$job_timeout" sby -f -d "$dir" "$file" "$task"
  ) >"$dir.log" 2>&1 || rc=$?
  case $rc in
    0) status=PASS ;;
    2) status=FAIL ;;
    4) status=UNKNOWN ;;
    124) status=TIMEOUT ;;
    *) status=ERROR ;;
  esac
  # A pass must also be what the tool itself wrote
  if [[ $status == PASS ]] && ! grep -q "DONE (PASS, rc=0)" "$dir.log"; then
    status=ERROR
  fi
  echo "$status $(($(date +%s) - start))" >"$dir.result"
  echo "formal: $name finished: $status in $(($(date +%s) - start)) s"
}

echo "formal: ${#names[@]} jobs, up to $jobs at a time, $cpu_limit s of processor time for each process and $job_timeout s in all for each job"
running=0
for i in "${!names[@]}"; do
  rm -f "$out_dir/${names[$i]}.result"
  echo "formal: starting ${names[$i]} (${files[$i]}, task ${tasks[$i]})"
  run_job "${names[$i]}" "${files[$i]}" "${tasks[$i]}" &
  running=$((running + 1))
  if ((running >= jobs)); then
    wait -n || true
    running=$((running - 1))
  fi
done
wait || true

# Tally; a listed known issue may fail, but never error or time out
failed=0
known=0
printf '%-24s %-8s %8s\n' job result seconds
for name in "${names[@]}"; do
  result_file=$out_dir/$name.result
  if [[ ! -f $result_file ]]; then
    printf '%-24s %-8s %8s\n' "$name" MISSING -
    failed=$((failed + 1))
    continue
  fi
  read -r status seconds <"$result_file"
  printf '%-24s %-8s %8s\n' "$name" "$status" "$seconds"
  if [[ $status == PASS ]]; then
    if [[ -f $known_file ]] && grep -q "^$name " "$known_file"; then
      echo "formal: $name is listed as a known issue but passed"
    fi
    continue
  fi
  if [[ $status == FAIL && -f $known_file ]] && grep -q "^$name " "$known_file"; then
    echo "formal: known issue: $(grep "^$name " "$known_file")"
    known=$((known + 1))
    continue
  fi
  echo "formal: $name: $status, see $out_dir/$name.log"
  failed=$((failed + 1))
done

echo "formal: ${#names[@]} jobs, $failed failed, $known listed known issues"
if ((failed > 0)); then
  exit 1
fi
