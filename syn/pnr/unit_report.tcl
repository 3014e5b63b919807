# Routed unit summary

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Count cells, leaving out fill and tap cells
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}

# Count signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts "summary cells $cells"
puts "summary macros $macros"
puts "summary nets $nets"
puts "summary unrouted $unrouted"

# Report the worst setup and hold slack of every corner
foreach corner [sta::corners] {
  set name [$corner name]
  puts "summary setup $name [format %.3f [worst_slack -max -corner $name]]"
  puts "summary hold $name [format %.3f [worst_slack -min -corner $name]]"
}

# Check that every shape of the supplies is connected
foreach supply {VDD VSS} {
  puts "summary grid $supply [check_power_grid -net $supply]"
}
