# Static timing of the synthesized netlist at the slow and fast corners

set top $::env(BNV_TOP)
set out $::env(BNV_REPORT_DIR)

# Read both corners
define_corners wc bc
foreach lib [lsort -unique $::env(BNV_WC_LIBS)] {
  read_liberty -corner wc $lib
}
foreach lib [lsort -unique $::env(BNV_BC_LIBS)] {
  read_liberty -corner bc $lib
}
read_verilog $::env(BNV_NETLIST)
link_design $top
read_sdc $::env(BNV_SDC)

# Drop the reset input before placement because its net is unbuffered until
# the floorplan repair adds a buffer tree, and an unbuffered net with tens of
# thousands of loads would hide every real path. Layout runs time it again.
set_false_path -from [get_ports rst_n]

# Name the unit of a path point from flattened names. A flop that lost its
# name in synthesis is placed by the nearest named net along the path.
proc unit_of_name {name} {
  set name [string trimleft $name "\\"]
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

proc worst_paths {corner delay count file} {
  set channel [open $file w]
  puts $channel [format "%-10s %-6s %-18s %-18s %s" "slack_ps" "levels" "start_unit" "end_unit" \
      "startpoint -> endpoint"]
  foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
      -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set pins [path_pins $path_end]
    puts $channel [format "%-10.1f %-6d %-18s %-18s %s -> %s" \
        [expr {[$path_end slack] * 1e12}] [logic_levels $pins] \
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

# Summarize slack
set summary [open $out/${top}_slack.txt w]
foreach corner {wc bc} {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  set tns [sta::total_negative_slack -corner $corner -max]
  puts $summary [format "%s setup_wns_ps %.1f setup_tns_ps %.1f hold_wns_ps %.1f" $corner $setup $tns $hold]
  puts "sta: $corner worst setup slack [format %.1f $setup] ps, worst hold slack [format %.1f $hold] ps"
}
close $summary

# List the worst paths of both kinds
puts "sta: writing the 20 worst setup and hold paths"
worst_paths wc max 20 $out/${top}_setup_wc.txt
worst_paths bc max 20 $out/${top}_setup_bc.txt
worst_paths bc min 20 $out/${top}_hold_bc.txt
worst_paths wc min 20 $out/${top}_hold_wc.txt

# Group up to 10,000 failing setup endpoints by unit pair
set pairs [failing_pairs wc max 10000 $out/${top}_setup_wc_units.txt]
puts "sta: $pairs unit pairs with failing setup endpoints at wc"

# Keep full reports of the worst path at each corner
report_checks -corner wc -path_delay max -fields {fanout cap slew} -digits 1 > $out/${top}_path_setup_wc.rpt
report_checks -corner bc -path_delay min -fields {fanout cap slew} -digits 1 > $out/${top}_path_hold_bc.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/${top}_drv.rpt
