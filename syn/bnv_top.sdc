# Babaco-NVMe timing constraints

# Times are in picoseconds, the ASAP7 library unit
set clock_period 1739
create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 30 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# Every neighbour (PCIe bridge, DRAM controller, firmware port, FTL) runs on
# this clock. It launches from a flop with some logic after it and captures
# into a flop with some logic before it, so 30 percent of the period is left
# to the neighbour on each side. The minimum input delay is a fast-corner flop
# clock-to-output, and the minimum output delay gives the receiving flop 20 ps
# of hold with no wire delay.
set io_max [expr {round(0.30 * $clock_period)}]
set input_min 50
set output_min -20

# Take the port delays from the clock pin of one of this block's own flops
# rather than from the clk port. In the chip the neighbours' flops are on the
# same balanced clock tree, so they launch and capture late by the same
# insertion delay as the flops here, at every corner. Before the clock tree
# is built the reference pin sees the ideal clock edge, as the port does, so
# the synthesis timing is unchanged. A virtual clock with a fixed source
# latency would fit one corner only, because the insertion delay at WC is
# about twice that at BC. Min and max use the same pin.
set reference_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {![get_property $cell is_macro] && ![get_property $cell is_memory]} {
    lappend reference_pins [get_full_name $pin]
  }
}

# Pick the first flop by name, and fall back to the port without a flop
set reference {}
if {$reference_pins ne {}} {
  set reference [list -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]]
}

# Apply the port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock {*}$reference $data_inputs
set_input_delay -min $input_min -clock core_clock {*}$reference $data_inputs
set_output_delay -max $io_max -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $output_min -clock core_clock {*}$reference [all_outputs]
