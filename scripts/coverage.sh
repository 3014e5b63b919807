#!/usr/bin/env bash
# Line, branch and cover point coverage of the top-level tests in Verilator

set -uo pipefail
cd "$(dirname "$0")/.."
source scripts/jobs.sh

build=${COV_BUILD:-GftCfgDefault}
out_dir=${BUILD_DIR:-build}/coverage
export JOBS=${COV_JOBS:-${JOBS:-$(nproc)}}
build_jobs=${COV_BUILD_JOBS:-$(((JOBS + 1) / 2))}
exclusions=dv/coverage_exclusions.txt
known_file=dv/known_issues.txt
times_file=dv/test_times.txt

fail() {
  echo "coverage: $*"
  exit 1
}

# Refuse to run without the tools and files the run needs
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool missing"
done
for file in dv/top/tests.txt dv/top/files.f "$exclusions" "$times_file"; do
  [[ -f $file ]] || fail "$file missing"
done

# List the top-level tests of the build, each once
mapfile -t tests < <(awk -v b="$build" '$1 !~ /^#/ && NF && ($2 == b || ($2 == "" && b == "GftCfgDefault")) {print $1}' \
  dv/top/tests.txt | sort -u)
if [[ -n ${COV_TESTS:-} ]]; then
  read -r -a tests <<<"$COV_TESTS"
  echo "coverage: only the tests named in COV_TESTS"
fi
[[ ${#tests[@]} -gt 0 ]] || fail "no top-level tests for $build in dv/top/tests.txt"

obj=$out_dir/obj

# Translate the testbench with line, branch and cover group counting, on one core
verilate_testbench() {
  echo "coverage: translating tb_top for $build"
  rm -rf "$obj"

  # Count no lines or branches of the testbench, whose cover groups are still counted. The
  # report reads only the lines and branches of the RTL, and leaving out the testbench's 11,000
  # points took about 8% off the runs.
  cat >"$out_dir/testbench.vlt" <<'VLT'
`verilator_config
coverage_off -file "*dv/top/tb_top.sv"
coverage_off -file "*dv/top/tb_tests_*.svh"
coverage_off -file "*dv/top/tb_drivers.svh"
coverage_off -file "*dv/top/tb_dpi*.svh"
coverage_off -file "*dv/top/tb_bounds.svh"
coverage_off -file "*dv/top/gft_regs.svh"
VLT

  # Split the functions of the design at 3,000 statements, because -Os takes minutes on the
  # largest of them whole and seconds on their parts
  if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user --output-split-cfuncs 3000 -DGFT_BUILD="$build" -Mdir "$obj" "$out_dir/testbench.vlt" -f dv/top/files.f \
    -LDFLAGS "$(cc -print-file-name=libz.a)" \
    --top-module tb_top -o tb >"$out_dir/build.log" 2>&1; then
    tail -n 20 "$out_dir/build.log"
    fail "verilator failed, see $out_dir/build.log"
  fi
  tail -n 1 "$out_dir/build.log"
}

# Compile the translated testbench on build_jobs cores
build_testbench() {
  local begin
  begin=$(date +%s)
  echo "coverage: compiling tb_top for $build on $build_jobs jobs"
  [[ -f $obj/Vtb_top.mk ]] || fail "no translated testbench in $obj"

  # Compile the largest fast file, the coroutine that holds every test, at -O0 and without the
  # precompiled header, because at -Os it alone takes most of the build. It starts at once, told
  # not to make the header, which the other files need built with their own options. A slow
  # file, such as the coverage set-up, may be larger, but it would make the slow header beside
  # the build below and leave it corrupt.
  make_vl() {
    make -s -C "$obj" -f Vtb_top.mk "$@" >>"$out_dir/build.log" 2>&1
  }
  largest=$(cd "$obj" && ls -S -- *.cpp | grep -v '__Slow\.cpp$' | head -n 1)
  mapfile -t objects < <(cd "$obj" && ls -S -- *.cpp | grep -vxF "$largest" | sed 's/\.cpp$/.o/')
  make_vl -o Vtb_top__pch.h.fast.gch "${largest%.cpp}.o" OPT_FAST=-O0 VK_PCH_I_FAST="-include Vtb_top__pch.h" &
  tests_pid=$!
  make_vl -j 2 Vtb_top__pch.h.fast.gch Vtb_top__pch.h.slow.gch || fail "build failed, see $out_dir/build.log"
  make_vl -j "$(((build_jobs > 1) ? build_jobs - 1 : 1))" "${objects[@]}" ||
    fail "build failed, see $out_dir/build.log"
  wait "$tests_pid" || fail "build failed, see $out_dir/build.log"
  make_vl -j "$build_jobs" || fail "build failed, see $out_dir/build.log"
  [[ -x $obj/tb ]] || fail "no testbench binary in $obj"
  echo "coverage: compiled in $(($(date +%s) - begin)) s"
}

# Merge the data of every test and judge the figures
merge_data() {
  mapfile -t data_files < <(find "$out_dir/data" -name '*.dat' -size +0 | sort)
  [[ ${#data_files[@]} -gt 0 ]] || fail "no coverage data written"
  verilator_coverage --write "$out_dir/merged.dat" "${data_files[@]}" >"$out_dir/merge.log" 2>&1 ||
    fail "merge failed, see $out_dir/merge.log"
  verilator_coverage --annotate "$out_dir/annotated" --annotate-min 1 "$out_dir/merged.dat" \
    >"$out_dir/annotate.log" 2>&1 || fail "annotation failed, see $out_dir/annotate.log"
  echo "coverage: merged ${#data_files[@]} data files, annotated sources in $out_dir/annotated"
  python3 scripts/coverage_report.py "$out_dir/merged.dat" --exclusions "$exclusions" \
    --report "$out_dir/report.txt"
}

# Steps run as jobs of the schedule
case ${1:-} in
  verilate)
    verilate_testbench
    exit 0
    ;;
  build)
    build_testbench
    exit 0
    ;;
  merge)
    merge_data
    exit $?
    ;;
esac

# Build, one job a test, then the merge behind them all
fresh_dirs "$out_dir/data" "$out_dir/logs" "$out_dir/out"
new_jobs coverage "$out_dir/jobs.tsv"
build_job=build/coverage:$build
if [[ ${COV_KEEP_BUILD:-0} == 1 && -x $obj/tb ]]; then
  echo "coverage: keeping the build in $obj"
  build_job=-
else
  add_job "verilate/coverage:$build" 1 - 3600 7200 "$out_dir/verilate.out" "bash scripts/coverage.sh verilate"
  add_job "$build_job" "$build_jobs" "verilate/coverage:$build" 3600 7200 "$out_dir/build.out" \
    "COV_BUILD_JOBS=$build_jobs bash scripts/coverage.sh build"
fi
if [[ ${COV_BUILD_ONLY:-0} == 1 ]]; then
  echo "coverage: build only, no tests run"
  tests=()
fi
for name in "${tests[@]}"; do
  mkdir -p "$out_dir/out/$name"
  add_job "coverage/$name" 1 "$build_job" "$sim_cpu_limit" "$sim_wall_limit" "$out_dir/logs/$name.log" \
    "$obj/tb +verilator+seed+${SEED:-1} +seed=${SEED:-1} +test=$name +outdir=$out_dir/out/$name +verilator+coverage+file+$out_dir/data/$name.dat"
done
if [[ ${#tests[@]} -gt 0 ]]; then
  add_job merge/coverage 1 "~coverage/*" 1800 3600 "$out_dir/merge.out" "bash scripts/coverage.sh merge"
fi
echo "coverage: ${#tests[@]} tests of $build"
schedule

# The build must pass, and so must every test that is not a listed known issue
if [[ $build_job != - ]]; then
  for step in verilate build; do
    read -r status _ <<<"$(job_result "$step/coverage:$build")"
    cat "$out_dir/$step.out" 2>/dev/null
    [[ $status == PASS ]] || fail "$step $status, see $out_dir/$step.out and $out_dir/build.log"
  done
fi
[[ ${#tests[@]} -gt 0 ]] || exit 0
failed=0
for name in $(printf '%s\n' "${tests[@]}" | sort); do
  read -r status rc _ <<<"$(job_result "coverage/$name")"
  tally=$(grep -E "^tb_top: [0-9]+ passed, [0-9]+ failed$" "$out_dir/logs/$name.log" 2>/dev/null | tail -n 1)
  if [[ $status == PASS && $tally =~ ", 0 failed"$ ]]; then
    echo "PASS $name"
    [[ -s $out_dir/data/$name.dat ]] || { echo "coverage: $name passed but wrote no data"; failed=$((failed + 1)); }
  elif grep -q "^\(coverage/\)\?top/$name:$build " "$known_file"; then
    echo "FAIL $name ($status, exit $rc${tally:+, $tally})"
    echo "coverage: known issue: top/$name:$build"
  else
    echo "FAIL $name ($status, exit $rc${tally:+, $tally}, see $out_dir/logs/$name.log)"
    failed=$((failed + 1))
  fi
done
write_times "$out_dir/times.txt"
((failed == 0)) || fail "$failed tests failed or left no data, logs in $out_dir/logs"

# Figures of the RTL and the cover points, from the merge job
cat "$out_dir/merge.out" 2>/dev/null
read -r status rc _ <<<"$(job_result merge/coverage)"
case $status:$rc in
  PASS:0) exit 0 ;;
  FAIL:3)
    # A miss against the target is allowed only while it is a listed known issue
    if grep -q "^coverage/$build " "$known_file"; then
      echo "coverage: known issue: $(grep "^coverage/$build " "$known_file")"
      exit 0
    fi
    fail "miss against the target, and not a listed known issue"
    ;;
  *) fail "report $status (exit $rc), see $out_dir/merge.out" ;;
esac
