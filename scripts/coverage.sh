#!/usr/bin/env bash
# Line, branch and cover point coverage of the top-level tests in Verilator

set -uo pipefail
cd "$(dirname "$0")/.."

build=${COV_BUILD:-GftCfgDefault}
out_dir=${BUILD_DIR:-build}/coverage
jobs=${COV_JOBS:-$(nproc)}
build_jobs=${COV_BUILD_JOBS:-$(nproc)}
build_nice=${COV_BUILD_NICE:-0}
test_timeout=${COV_TIMEOUT:-1800}
exclusions=dv/coverage_exclusions.txt
known_file=dv/known_issues.txt
times_file=dv/test_times.txt

fail() {
  echo "coverage: $*"
  exit 1
}

# Refuse to run without the tools and files the run needs
for tool in verilator verilator_coverage python3 nice timeout; do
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

rm -rf "$out_dir/data" "$out_dir/logs" "$out_dir/out"
mkdir -p "$out_dir/data" "$out_dir/logs" "$out_dir/out"
start=$(date +%s)
obj=$out_dir/obj

# Build the testbench with line, branch and cover group counting, or keep the last build on request
if [[ ${COV_KEEP_BUILD:-0} == 1 && -x $obj/tb ]]; then
  echo "coverage: keeping the build in $obj"
else
  echo "coverage: building tb_top for $build"
  rm -rf "$obj"

  # Split the functions of the design at 3,000 statements, because -Os takes minutes on the
  # largest of them whole and seconds on their parts
  if ! nice -n "$build_nice" verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user --output-split-cfuncs 3000 -DGFT_BUILD="$build" -Mdir "$obj" -f dv/top/files.f \
    -LDFLAGS "$(cc -print-file-name=libz.a)" \
    --top-module tb_top -o tb >"$out_dir/build.log" 2>&1; then
    tail -n 20 "$out_dir/build.log"
    fail "verilator failed, see $out_dir/build.log"
  fi

  # Compile the largest file, the coroutine that holds every test, at -O0 and without the
  # precompiled header, because at -Os it alone takes most of the build. It starts at once, told
  # not to make the header, which the other files need built with their own options.
  make_vl() {
    nice -n "$build_nice" make -s -C "$obj" -f Vtb_top.mk "$@" >>"$out_dir/build.log" 2>&1
  }
  largest=$(cd "$obj" && ls -S -- *.cpp | head -n 1)
  mapfile -t objects < <(cd "$obj" && ls -S -- *.cpp | grep -vxF "$largest" | sed 's/\.cpp$/.o/')
  make_vl -o Vtb_top__pch.h.fast.gch "${largest%.cpp}.o" OPT_FAST=-O0 VK_PCH_I_FAST="-include Vtb_top__pch.h" &
  tests_pid=$!
  make_vl -j 2 Vtb_top__pch.h.fast.gch Vtb_top__pch.h.slow.gch || fail "build failed, see $out_dir/build.log"
  make_vl -j "$(((build_jobs > 1) ? build_jobs - 1 : 1))" "${objects[@]}" ||
    fail "build failed, see $out_dir/build.log"
  wait "$tests_pid" || fail "build failed, see $out_dir/build.log"
  make_vl -j "$build_jobs" || fail "build failed, see $out_dir/build.log"
  [[ -x $obj/tb ]] || fail "no testbench binary in $obj"
  echo "coverage: built in $(($(date +%s) - start)) s"
fi

# Stop after the build on request, so that the build can run beside other work
if [[ ${COV_BUILD_ONLY:-0} == 1 ]]; then
  echo "coverage: build only, no tests run"
  exit 0
fi

# Run one test with its own data file and output folder
run_one() {
  local name=$1 log rc tally begin
  begin=$(date +%s)
  log=$out_dir/logs/$name.log
  mkdir -p "$out_dir/out/$name"
  nice -n 10 timeout "$test_timeout" "$out_dir/obj/tb" +verilator+seed+"${SEED:-1}" +test="$name" \
    +outdir="$out_dir/out/$name" +verilator+coverage+file+"$out_dir/data/$name.dat" >"$log" 2>&1
  rc=$?
  echo "$name $(($(date +%s) - begin))" >>"$out_dir/times.txt"
  tally=$(grep -E "^tb_top: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  if [[ $rc -eq 0 && $tally =~ ", 0 failed"$ ]]; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc${tally:+, $tally})"
  fi
}
export -f run_one
export out_dir test_timeout

# Start the longest tests first, from their run times in dv/test_times.txt, and a test not listed
# there ahead of them all
mapfile -t ordered < <(printf '%s\n' "${tests[@]}" | awk '
  NR == FNR { if ($1 ~ /^coverage\// && NF >= 2) seconds[substr($1, 10)] = $2; next }
  { print (($1 in seconds) ? seconds[$1] : 1e9), NR, $1 }' "$times_file" - | sort -k1,1gr -k2,2n | cut -d' ' -f3)
[[ ${#ordered[@]} -eq ${#tests[@]} ]] || fail "ordering the tests lost some of them"

echo "coverage: ${#tests[@]} tests, $jobs at a time, the longest first"
rm -f "$out_dir/times.txt"
results=$(printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort)
echo "$results"
[[ $(grep -c . <<<"$results") -eq ${#tests[@]} ]] || fail "some tests left no verdict"

# A failing test must be a listed known issue, in the simulator or in this build alone, and every
# passing test must leave data
failed=0
while read -r verdict name _; do
  [[ -z $verdict ]] && continue
  if [[ $verdict == PASS ]]; then
    [[ -s $out_dir/data/$name.dat ]] || { echo "coverage: $name passed but wrote no data"; failed=$((failed + 1)); }
  elif grep -q "^\(coverage/\)\?top/$name:$build " "$known_file"; then
    echo "coverage: known issue: top/$name:$build"
  else
    failed=$((failed + 1))
  fi
done <<<"$results"
((failed == 0)) || fail "$failed tests failed or left no data, logs in $out_dir/logs"

# Merge the data of every test
mapfile -t data_files < <(find "$out_dir/data" -name '*.dat' -size +0 | sort)
[[ ${#data_files[@]} -gt 0 ]] || fail "no coverage data written"
verilator_coverage --write "$out_dir/merged.dat" "${data_files[@]}" >"$out_dir/merge.log" 2>&1 ||
  fail "merge failed, see $out_dir/merge.log"
verilator_coverage --annotate "$out_dir/annotated" --annotate-min 1 "$out_dir/merged.dat" \
  >"$out_dir/annotate.log" 2>&1 || fail "annotation failed, see $out_dir/annotate.log"
echo "coverage: merged ${#data_files[@]} data files, annotated sources in $out_dir/annotated"

# Figures of the RTL and the cover points
python3 scripts/coverage_report.py "$out_dir/merged.dat" --exclusions "$exclusions" \
  --report "$out_dir/report.txt"
rc=$?
echo "coverage: finished in $(($(date +%s) - start)) s"
case $rc in
  0) exit 0 ;;
  3)
    # A miss against the target is allowed only while it is a listed known issue
    if grep -q "^coverage/$build " "$known_file"; then
      echo "coverage: known issue: $(grep "^coverage/$build " "$known_file")"
      exit 0
    fi
    fail "miss against the target, and not a listed known issue"
    ;;
  *) fail "report failed" ;;
esac
