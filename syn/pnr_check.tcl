# Routed layout check with extracted parasitics

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set summary [open $::env(BNV_REPORT_DIR)/check.txt w]

# Count signal nets with two or more pins that have no routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "pnr: unrouted net [$net getName]"
    }
  }
}
puts $summary "nets $nets"
puts $summary "unrouted_nets $unrouted"
puts "pnr: $nets signal nets, $unrouted unrouted"

# Sum standard cell and macro area, leaving out fill cells
set micron [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE_SPACER" && ![$master isFiller]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($micron * $micron)}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]
puts $summary [format "cells %d" $cells]
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "macros %d" $macros]
puts $summary [format "macro_area_um2 %.1f" $macro_area]
puts $summary [format "core_area_um2 %.1f" $core_area]
puts $summary [format "utilization_pct %.1f" $utilization]
puts [format "pnr: %d cells %.1f um2, %d macros %.1f um2, core %.1f um2, utilization %.1f %%" \
    $cells $cell_area $macros $macro_area $core_area $utilization]

# Time both corners
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set tns [sta::total_negative_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  puts $summary [format "%s_setup_wns_ps %.1f" $corner $setup]
  puts $summary [format "%s_setup_tns_ps %.1f" $corner $tns]
  puts $summary [format "%s_hold_wns_ps %.1f" $corner $hold]
  puts $summary [format "%s_hold_tns_ps %.1f" $corner $hold_tns]
  puts [format "pnr: %s setup WNS %.1f ps TNS %.1f ps, hold WNS %.1f ps TNS %.1f ps" $corner \
      $setup $tns $hold $hold_tns]
}
report_checks -path_delay max -group_path_count 10 -format end > $::env(BNV_REPORT_DIR)/setup.rpt
report_checks -path_delay min -group_path_count 10 -format end > $::env(BNV_REPORT_DIR)/hold.rpt
report_checks -path_delay max -fields {slew cap fanout} > $::env(BNV_REPORT_DIR)/path_setup.rpt
report_checks -path_delay min -fields {slew cap fanout} > $::env(BNV_REPORT_DIR)/path_hold.rpt
puts $summary "done 1"
close $summary
puts "pnr: check done"
