#!/usr/bin/env bash
# Prove one unit's netlist equal to its RTL
#
# Usage: eqcheck_unit.sh UNIT BUILD [NETLIST [STAGES]]
# Without NETLIST the unit is synthesized here with its stages kept. The run
# folder is build/eq/UNIT.BUILD unless EQ_RUN names another, and only an exit of 0 from the checker passes.
# EQ_RESET (NAME=0 or NAME=1) names the reset that the claim starts from.
# EQ_VIA names the synthesized netlist that NETLIST was laid out from. The
# RTL is then proved against EQ_VIA, and NETLIST against EQ_VIA register by
# register, and both proofs must pass.

set -uo pipefail

unit=$1
build=$2
netlist=${3:-}
stages=${4:-}

: "${PDK_ROOT:=/opt/pdk}"
ref_dir=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$ref_dir/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_libs=$(ls "$ref_dir"/sg13g2_sram/lib/*_slow_1p08V_125C.lib 2>/dev/null | sort)
lefs="$ref_dir/sg13g2_stdcell/lef/sg13g2_tech.lef $ref_dir/sg13g2_stdcell/lef/sg13g2_stdcell.lef"
threads=${EQ_THREADS:-4}
budget=${EQ_BUDGET_S:-1800}

root=$(pwd -P)
via=${EQ_VIA:-}
routed=""
if [[ -n $via ]]; then
  if [[ -z $netlist || ! -f $via ]]; then
    echo "eqcheck: FAIL, EQ_VIA needs NETLIST and an existing netlist, not '$via'"
    exit 1
  fi
  routed=$netlist
  netlist=$via
fi
run=$root/${EQ_RUN:-build/eq/$unit.$build}
inputs=$run/in

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck: $tool missing"; exit 1; }
done
if [[ ! -f $std_lib || -z $sram_libs ]]; then
  echo "eqcheck: cell libraries missing under $ref_dir"
  exit 1
fi

rm -rf "$run"
mkdir -p "$inputs"
grep -v '^#' rtl/gft.f | grep -v '^$' | grep -v '_stubs.sv' >"$inputs/design.f"

lib_args=(--lib "$std_lib")
for lib in $sram_libs; do
  lib_args+=(--lib "$lib")
done
lef_args=()
for lef in $lefs; do
  lef_args+=(--lef "$lef")
done
defines=(-DGFT_SRAM_MACROS -DGFT_BUILD="$build")

# Synthesize the unit unless a netlist is given
if [[ -z $netlist ]]; then
  echo "eqcheck: synthesizing $unit in $build"
  if ! gatesyn --top "$unit" "${lib_args[@]}" "${lef_args[@]}" --sdc syn/unit.sdc \
    --same-polarity --threads "$threads" --stages "$inputs/stages" "${defines[@]}" \
    -o "$inputs/net.v" -f "$inputs/design.f" >"$run/synth.log" 2>&1; then
    grep -E '^(ERROR|Error)' "$run/synth.log" | head -n 10
    echo "eqcheck: FAIL, synthesis of $unit stopped, see $run/synth.log"
    exit 1
  fi
else
  if [[ ! -f $netlist ]]; then
    echo "eqcheck: FAIL, netlist $netlist missing"
    exit 1
  fi
  echo "eqcheck: taking the netlist $netlist"
  cp "$netlist" "$inputs/net.v"
  if [[ -n $stages ]]; then
    if [[ ! -d $stages ]]; then
      echo "eqcheck: FAIL, stages folder $stages missing"
      exit 1
    fi
    cp -r "$stages" "$inputs/stages"
  fi
fi

# Write the RTL as the reference
echo "eqcheck: writing the reference of $unit"
if ! gatesyn ref --top "$unit" "${lib_args[@]}" "${defines[@]}" --findings "$inputs/findings.txt" \
  -o "$inputs/ref.v" -f "$inputs/design.f" >"$run/ref.log" 2>&1; then
  grep -E '^(ERROR|Error)' "$run/ref.log" | head -n 10
  echo "eqcheck: FAIL, the reference of $unit was not written, see $run/ref.log"
  exit 1
fi

# An unknown of the RTL may take any value in the netlist
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$inputs/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds unknowns, so they are taken as don't-care:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$inputs/findings.txt" | head -n 5
fi

# List the clocks the unit has; two clocks lift the control rule
clock_list=()
for clock in clk pclk; do
  if grep -qE "^\s*input\s+$clock\s*;" "$inputs/ref.v"; then
    clock_list+=("'$clock'")
  fi
done
clocks=$(IFS=,; echo "${clock_list[*]}")
extra=""
if [[ ${#clock_list[@]} -gt 1 ]]; then
  extra="control_rule: off"
fi
clock_line=""
if [[ ${#clock_list[@]} -gt 0 ]]; then
  clock_line="clock: [$clocks]"
fi

# Name the reset where EQ_RESET asks for it, such as rst_n=0, so that the
# claim starts after the reset instead of from every power-up state
reset_line=""
if [[ -n ${EQ_RESET:-} ]]; then
  if [[ ! ${EQ_RESET} =~ ^([A-Za-z_][A-Za-z0-9_]*)=([01])$ ]]; then
    echo "eqcheck: FAIL, EQ_RESET must read NAME=0 or NAME=1, not '${EQ_RESET}'"
    exit 1
  fi
  reset_line="reset: {${BASH_REMATCH[1]}: ${BASH_REMATCH[2]}}
reset_cycles: ${EQ_RESET_CYCLES:-2}"
fi

hints=""
if [[ -d $inputs/stages ]]; then
  hints="hints: ['in/stages']"
fi
liberty="'$std_lib'"
for lib in $sram_libs; do
  liberty+=", '$lib'"
done

cat >"$run/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$liberty]
mode: replace
golden_x: $golden_x
coarse_cells: true
$clock_line
$hints
$reset_line
$extra
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

echo "eqcheck: proving $unit ($build), golden_x $golden_x, clocks ${clocks:-none}, reset ${EQ_RESET:-none}"
(cd "$run" && eqcheck --config job.yaml >"$run/run.out" 2>&1)
status=$?
tail -n 5 "$run/run.out"
# Prove the laid-out netlist against the synthesized one, register by register
if [[ -n $routed && $status -eq 0 ]]; then
  echo "eqcheck: $netlist proved, now $routed against it register by register"
  if [[ ! -f $routed ]]; then
    echo "eqcheck: FAIL, netlist $routed missing"
    exit 1
  fi
  cp "$routed" "$inputs/routed.v"
  cat >"$run/hop.yaml" <<EOF
input_paths: ['in/net.v', 'in/routed.v']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$liberty]
mode: strict
$clock_line
$extra
threads: $threads
budget_wall_s: $budget
report_json: 'hop.json'
log_file: 'hop.log'
EOF
  (cd "$run" && eqcheck --config hop.yaml >"$run/hop.out" 2>&1)
  status=$?
  tail -n 5 "$run/hop.out"
fi

case $status in
  0) echo "eqcheck: PASS $unit $build" ;;
  1) echo "eqcheck: FAIL $unit $build, not equivalent" ;;
  2) echo "eqcheck: FAIL $unit $build, no answer within the budget" ;;
  *) echo "eqcheck: FAIL $unit $build, the checker could not run (exit $status)" ;;
esac
exit $status
