#!/usr/bin/env bash
# Run every formal job and fail on any failed, errored or undecided proof

set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/jobs.sh

job_list=${1:-${FORMAL_LIST:-dv/formal/jobs.txt}}
known_file=dv/formal/known_issues.txt
out_dir=${BUILD_DIR:-build}/formal
job_timeout=${FORMAL_TIMEOUT:-3600}
cpu_limit=${FORMAL_CPU_LIMIT:-2700}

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
smtbmc=$(pwd)/scripts/smtbmc_witness.sh

# Processes of one job: a prove task of smtbmc runs its base case and induction side by side
job_slots() {
  local file=$1 task=$2 mode engine
  mode=$(awk -v task="$task" '$1 == task ":" && $2 == "mode" {print $3} $1 == "mode" {print $2}' "$file" | head -n 1)
  engine=$(awk -v task="$task" '/^\[/ {inside = ($0 == "[engines]"); next}
    inside && ($1 == task ":" || $1 !~ /:$/) && NF {print ($1 ~ /:$/) ? $2 : $1; exit}' "$file")
  if [[ $mode == prove && $engine == smtbmc ]]; then
    echo 2
  else
    echo 1
  fi
}

# One job a proof, bounded by the processor time of each process and by a far wall-clock limit
new_jobs formal "$out_dir/jobs.tsv"
for i in "${!names[@]}"; do
  name=${names[$i]}
  rm -f "$out_dir/$name.result"
  add_job "formal/$name" "$(job_slots "${files[$i]}" "${tasks[$i]}")" - "$cpu_limit" "$job_timeout" "$out_dir/$name.log" \
    "TMPDIR=/tmp sby -f --smtbmc $smtbmc -d $out_dir/$name ${files[$i]} ${tasks[$i]}"
done
echo "formal: ${#names[@]} jobs, $cpu_limit s of processor time for each process and $job_timeout s in all for each job"
schedule

# Name each verdict from the exit code of sby, and take a pass only when sby wrote one
for name in "${names[@]}"; do
  read -r status rc seconds <<<"$(job_result "formal/$name")"
  case $status:$rc in
    PASS:0) status=PASS ;;
    FAIL:2) status=FAIL ;;
    FAIL:4) status=UNKNOWN ;;
    TIMEOUT:*) status=TIMEOUT ;;
    MISSING:*) continue ;;
    *) status=ERROR ;;
  esac
  if [[ $status == PASS ]] && ! grep -q "DONE (PASS, rc=0)" "$out_dir/$name.log"; then
    status=ERROR
  fi
  echo "$status $seconds" >"$out_dir/$name.result"
done
write_times "$out_dir/times.txt"

# Tally; a listed known issue may fail, but never error or time out
failed=0
known=0
printf '%-24s %-8s %12s\n' job result 'processor s'
for name in "${names[@]}"; do
  result_file=$out_dir/$name.result
  if [[ ! -f $result_file ]]; then
    printf '%-24s %-8s %12s\n' "$name" MISSING -
    failed=$((failed + 1))
    continue
  fi
  read -r status seconds <"$result_file"
  printf '%-24s %-8s %12s\n' "$name" "$status" "$seconds"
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
