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

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
