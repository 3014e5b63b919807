#!/usr/bin/env bash
# Run one top-level test on the synthesized switch
#
# Usage: gls.sh BUILD TEST SEED NETLIST
# The netlist starts from unknown values, with the kit's cell models (timing
# paths off) and the SRAM macro models of dv/gls.

set -uo pipefail

build=$1
test_name=$2
seed=$3
netlist=$4

: "${PDK_ROOT:=/opt/pdk}"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
run=build/gls/$build

command -v poppy >/dev/null || { echo "gls: the simulator (poppy) is missing"; exit 1; }
for file in "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"; do
  if [[ ! -f $file ]]; then
    echo "gls: FAIL, $file missing"
    exit 1
  fi
done

mkdir -p "$run"

# Rename the netlist's top so that the wrapper of dv/gls can take its place
top_count=$(grep -c '^module gft_switch\b' "$netlist")
if [[ $top_count -ne 1 ]]; then
  echo "gls: FAIL, $netlist holds $top_count modules named gft_switch"
  exit 1
fi
sed 's/^module gft_switch\b/module gft_switch_gates/' "$netlist" >"$run/gft_switch_gates.v"

cat >"$run/files.f" <<EOF
rtl/common/gft_pkg.sv
$cells/sg13g2_udp.v
$cells/sg13g2_stdcell.v
dv/gls/gft_gls_sram_models.sv
$run/gft_switch_gates.v
dv/gls/gft_switch_gls.sv
+incdir+dv/top
dv/top/tb_top.sv
EOF

# Build the reference model's C files of the testbench's own list with zlib linked in
model_c=$(grep -E '^dv/model/.*\.c$' dv/top/files.f)
if ! grep -q 'gft_model\.c$' <<<"$model_c"; then
  echo "gls: FAIL, no reference model in dv/top/files.f"
  exit 1
fi
# shellcheck disable=SC2086
if ! cc -shared -fPIC -O2 -o "$run/gft_model.so" $model_c "$(cc -print-file-name=libz.a)"; then
  echo "gls: FAIL, the reference model did not build"
  exit 1
fi

echo "gls: $test_name on $netlist ($build), seed $seed, log $run/$test_name.log"
poppy sim -f "$run/files.f" -sv_lib "$run/gft_model" --top tb_top --seed "$seed" -nospecify \
  +define+GFT_BUILD="$build" +test="$test_name" +seed="$seed" >"$run/$test_name.log" 2>&1
status=$?
grep -E '^(gls:|tb_top:)' "$run/$test_name.log" | grep -v 'frer_stats' | tail -n 12

# Say so when the simulator replayed the run without its fast forms
if grep -qE '^poppy: note: .*starting anew' "$run/$test_name.log"; then
  grep -E '^poppy: note: .*(starting anew|slower form)' "$run/$test_name.log" | head -n 3
fi
if [[ $status -ne 0 ]]; then
  grep -iE 'error' "$run/$test_name.log" | head -n 10
  echo "gls: FAIL, the simulator exited with $status"
  exit 1
fi
if ! grep -qE '^tb_top: [0-9]+ passed, 0 failed' "$run/$test_name.log"; then
  echo "gls: FAIL, no clean result of $test_name"
  exit 1
fi
if ! grep -q '^gls: .* edges judged, 0 with an unknown' "$run/$test_name.log"; then
  echo "gls: FAIL, no clean report of the control outputs"
  exit 1
fi
echo "gls: PASS $test_name on the $build netlist"
