# Whole-switch synthesis with the latest paths and the cells by unit
#
# gatesyn tools/synth_paths.tcl <build> <folder> <threads> <by-unit: 0 or 1> <libraries..>

lassign $argv build folder threads by_unit
set libraries [lrange $argv 4 end]
set pdk_ref [file dirname [file dirname [file dirname [lindex $libraries 0]]]]

# Read the libraries and the design
foreach library $libraries {
  read_liberty $library
}
read_lef $pdk_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef

set sources {}
set list_file [open build/elab/design.f]
foreach line [split [read $list_file] "\n"] {
  if {[string trim $line] ne ""} {
    lappend sources [string trim $line]
  }
}
close $list_file

read_rtl -top gft_switch -define GFT_SRAM_MACROS -define GFT_BUILD=$build {*}$sources

# Group the cells into the modules after a flat optimization, for the unit table
if {$by_unit} {
  set_keep_hierarchy -all -across
}
set_design_rules -same_polarity
set_thread_count $threads
read_sdc syn/gft.sdc

# Buffer high fan-out nets to register data pins here, as make synth does
set_layout_estimate -figures {pin_trees 16}

synthesize

# Report the result, the paths behind it and the cells
set prefix $folder/gft_switch.$build
if {$by_unit} {
  set prefix $prefix.units
}
report_results
report_estimate -path_count 4 > $prefix.estimate.txt
report_checks -path_count 200 -format end > $prefix.ends.txt
report_checks -path_count 1 > $prefix.path.txt
report_cell_usage > $prefix.stat
