#!/usr/bin/env bash
# Show that the equivalence check catches a planted fault
#
# Usage: eqcheck_fault.sh UNIT BUILD
# A copy of the unit's netlist from eqcheck_unit.sh gets one NAND2 turned
# into a NOR2. The check must end as not equivalent (exit 1).

set -uo pipefail

unit=$1
build=$2
netlist=build/eq/$unit.$build/in/net.v
copy_dir=build/eq_fault/$unit.$build

if [[ ! -f $netlist ]]; then
  echo "equiv-fault: FAIL, run make equiv U=$unit CFG=$build first"
  exit 1
fi
mkdir -p "$copy_dir"

# Plant the fault in the first NAND2 of the copy
if ! grep -q 'sg13g2_nand2_1 ' "$netlist"; then
  echo "equiv-fault: FAIL, $netlist has no NAND2 to change"
  exit 1
fi
sed '0,/sg13g2_nand2_1 /s//sg13g2_nor2_1 /' "$netlist" >"$copy_dir/net.v"
echo "equiv-fault: one NAND2 of $unit turned into a NOR2 in $copy_dir/net.v"

EQ_RUN=$copy_dir/run bash tools/eqcheck_unit.sh "$unit" "$build" "$copy_dir/net.v" >"$copy_dir/run.out" 2>&1
status=$?
tail -n 1 "$copy_dir/run.out"
if [[ $status -eq 1 ]]; then
  echo "equiv-fault: PASS, the planted fault was found"
  exit 0
fi
echo "equiv-fault: FAIL, the check ended with $status instead of 1"
exit 1
