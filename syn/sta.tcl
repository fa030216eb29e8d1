# Static timing of synthesized netlists at the slow and fast corners

set top $::env(BNV_TOP)
set out $::env(BNV_REPORT_DIR)
set children [expr {[info exists ::env(BNV_CHILDREN)] ? $::env(BNV_CHILDREN) : ""}]

# Read both corners
define_corners wc bc
foreach lib [lsort -unique $::env(BNV_WC_LIBS)] {
  read_liberty -corner wc $lib
}
foreach lib [lsort -unique $::env(BNV_BC_LIBS)] {
  read_liberty -corner bc $lib
}

# Link the block with the netlists of the units below it
foreach netlist $::env(BNV_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(BNV_SDC)

# Drop the reset input before placement because its net is unbuffered until
# the floorplan repair adds a buffer tree, and an unbuffered net with tens of
# thousands of loads would hide every real path. Layout runs time it again.
set_false_path -from [get_ports rst_n]

# Count the cells of this block, leaving out the units linked below it
proc block_stats {file} {
  global children
  set skip {}
  foreach cell [get_cells *] {
    if {[lsearch -exact $children [get_property $cell ref_name]] >= 0} {
      lappend skip "[get_full_name $cell]/"
    }
  }
  set cells 0
  set area 0.0
  set macros [dict create]
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set name [get_full_name $cell]
    set below 0
    foreach prefix $skip {
      if {[string first $prefix $name] == 0} {
        set below 1
        break
      }
    }
    if {$below} {
      continue
    }
    # A unit without a netlist is a black box with no library cell
    set library_cell [get_property $cell liberty_cell]
    if {$library_cell in {"" NULL}} {
      continue
    }
    incr cells
    set area [expr {$area + [get_property $library_cell area]}]
    if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
      dict incr macros [get_property $cell ref_name]
    }
  }
  set flops 0
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
      continue
    }
    set below 0
    foreach prefix $skip {
      if {[string first $prefix $name] == 0} {
        set below 1
        break
      }
    }
    if {!$below} {
      incr flops
    }
  }
  set macro_list {}
  dict for {macro count} $macros {
    lappend macro_list "${count}x$macro"
  }
  if {$macro_list eq {}} {
    set macro_list none
  }
  set channel [open $file w]
  puts $channel [format "cells %d flops %d area_um2 %.1f macros %s" $cells $flops $area \
      [join $macro_list ","]]
  close $channel
  puts [format "sta: %d cells, %d flops, %.1f um2, macros %s" $cells $flops $area \
      [join $macro_list ","]]
}

# Name the unit of a path point. Below the top a unit is the first instance
# in the hierarchy, and inside a flattened unit it is the first part of the
# dotted name. A flop that lost its name is placed by the nearest named net.
proc unit_of_name {name} {
  set name [string map {"\\" ""} $name]
  set slash [string first "/" $name]
  if {$slash >= 0} {
    return [string range $name 0 [expr {$slash - 1}]]
  }
  if {[regexp {^_[0-9]+_$} $name]} {
    return ""
  }
  set dot [string first "." $name]
  if {$dot < 0} {
    return "top"
  }
  return [string range $name 0 [expr {$dot - 1}]]
}

proc unit_of_path {pins} {
  foreach pin $pins {
    if {[get_property $pin is_port]} {
      return "port"
    }
    set unit [unit_of_name [get_full_name [get_cells -of_objects $pin]]]
    if {$unit ne ""} {
      return $unit
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne ""} {
      set unit [unit_of_name [get_full_name $net]]
      if {$unit ne ""} {
        return $unit
      }
    }
  }
  return "?"
}

# Count the gates between launch and capture, leaving out the launching flop
proc logic_levels {pins} {
  set levels 0
  foreach pin $pins {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![get_property [lindex $pins 0] is_port] && $levels > 0} {
    incr levels -1
  }
  return $levels
}

proc path_pins {path_end} {
  # Path pins run from the endpoint back to the startpoint
  set pins [lreverse [[$path_end path] pins]]
  if {[get_full_name [lindex $pins 0]] eq "clk"} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

# Find the largest fanout along a path, because nets are not buffered before
# placement and a net with hundreds of loads dominates the path delay
proc max_fanout {pins} {
  set fanout 0
  foreach pin $pins {
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set loads [llength [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin] \
        -filter "direction == input"]]
    if {$loads > $fanout} {
      set fanout $loads
    }
  }
  return $fanout
}

proc worst_paths {corner delay count file} {
  set channel [open $file w]
  puts $channel [format "%-10s %-6s %-7s %-18s %-18s %s" "slack_ps" "levels" "fanout" \
      "start_unit" "end_unit" "startpoint -> endpoint"]
  # Skip further bits of a bus that joins the same two cells
  set seen [dict create]
  foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
      -group_path_count [expr {$count * 500}] -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set pins [path_pins $path_end]
    set pair [regsub -all {\[[0-9]+\]} \
        "[get_full_name [lindex $pins 0]] [get_full_name [$path_end pin]]" ""]
    if {[dict exists $seen $pair]} {
      continue
    }
    dict set seen $pair 1
    if {[dict size $seen] > $count} {
      break
    }
    puts $channel [format "%-10.1f %-6d %-7d %-18s %-18s %s -> %s" \
        [expr {[$path_end slack] * 1e12}] [logic_levels $pins] [max_fanout $pins] \
        [unit_of_path $pins] [unit_of_path [lreverse $pins]] \
        [get_full_name [lindex $pins 0]] [get_full_name [$path_end pin]]]
  }
  close $channel
}

# Count failing endpoints by the pair of units that each worst path joins
proc failing_pairs {corner delay limit file} {
  set count [dict create]
  set worst [dict create]
  foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
      -group_path_count $limit -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0] {
    set pins [path_pins $path_end]
    set pair "[unit_of_path $pins] -> [unit_of_path [lreverse $pins]]"
    set slack [expr {[$path_end slack] * 1e12}]
    dict incr count $pair
    if {![dict exists $worst $pair] || $slack < [dict get $worst $pair]} {
      dict set worst $pair $slack
    }
  }
  set channel [open $file w]
  puts $channel [format "%-10s %-9s %s" "worst_ps" "endpoints" "start_unit -> end_unit"]
  foreach pair [lsort -command [list by_slack $worst] [dict keys $count]] {
    puts $channel [format "%-10.1f %-9d %s" [dict get $worst $pair] [dict get $count $pair] $pair]
  }
  close $channel
  return [dict size $count]
}

proc by_slack {worst a b} {
  expr {[dict get $worst $a] < [dict get $worst $b] ? -1 : 1}
}

# List the largest kept submodules and register arrays of this block
proc block_structures {file} {
  global children
  set cells [dict create]
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    if {[get_property $cell liberty_cell] in {"" NULL}} {
      continue
    }
    set name [string map {"\\" ""} [get_full_name $cell]]
    set parts [split $name "/"]
    if {[llength $parts] < 2} {
      set module "(not kept)"
    } else {
      set module [get_property [get_cells [lindex $parts 0]] ref_name]
      if {[lsearch -exact $children $module] >= 0} {
        continue
      }
    }
    dict incr cells $module
  }
  set flops [dict create]
  foreach cell [all_registers -cells] {
    if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
      continue
    }
    set name [string map {"\\" ""} [get_full_name $cell]]
    regsub -all {\[[0-9]+\]} $name "" array
    regsub {\$.*$} $array "" array
    dict incr flops $array
  }
  set channel [open $file w]
  puts $channel "cells module"
  foreach {module count} [lsort -stride 2 -index 1 -integer -decreasing $cells] {
    puts $channel [format "%-8d %s" $count $module]
  }
  puts $channel "\nflops register_array"
  set listed 0
  foreach {array count} [lsort -stride 2 -index 1 -integer -decreasing $flops] {
    puts $channel [format "%-8d %s" $count $array]
    if {[incr listed] == 25} {
      break
    }
  }
  close $channel
}

block_stats $out/stats.txt
block_structures $out/structures.txt

# Summarize slack, which these commands give in ps
set summary [open $out/slack.txt w]
foreach corner {wc bc} {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  set tns [sta::total_negative_slack -corner $corner -max]
  puts $summary [format "%s setup_wns_ps %.1f setup_tns_ps %.1f hold_wns_ps %.1f" $corner $setup \
      $tns $hold]
  puts [format "sta: %s worst setup slack %.1f ps, TNS %.1f ps, worst hold slack %.1f ps" $corner \
      $setup $tns $hold]
}
close $summary

# List the worst paths of both kinds
puts "sta: writing the 20 worst setup and hold paths"
worst_paths wc max 20 $out/setup_wc.txt
worst_paths bc max 20 $out/setup_bc.txt
worst_paths bc min 20 $out/hold_bc.txt
worst_paths wc min 20 $out/hold_wc.txt

# Group up to 10,000 failing endpoints by unit pair
set pairs [failing_pairs wc max 10000 $out/setup_wc_units.txt]
puts "sta: $pairs unit pairs with failing setup endpoints at wc"
set pairs [failing_pairs bc min 10000 $out/hold_bc_units.txt]
puts "sta: $pairs unit pairs with failing hold endpoints at bc"

# Keep full reports of the worst path at each corner
report_checks -corner wc -path_delay max -fields {fanout cap slew} -digits 1 > $out/path_setup_wc.rpt
report_checks -corner bc -path_delay min -fields {fanout cap slew} -digits 1 > $out/path_hold_bc.rpt
report_checks -corner wc -path_delay min -fields {fanout cap slew} -digits 1 > $out/path_hold_wc.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
puts "sta: done"
