# Slack of the routed layout at both corners, with extracted parasitics

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [open $::env(BNV_REPORT_DIR)/$::env(DESIGN_NAME)_slack.txt w]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $summary [format "%s setup_wns_ps %.1f hold_wns_ps %.1f" $corner $setup $hold]
  puts "pnr: $corner worst setup slack [format %.1f $setup] ps, worst hold slack [format %.1f $hold] ps"
}
close $summary
report_checks -path_delay max -group_path_count 10 -format end > $::env(BNV_REPORT_DIR)/$::env(DESIGN_NAME)_setup.rpt
report_checks -path_delay min -group_path_count 10 -format end > $::env(BNV_REPORT_DIR)/$::env(DESIGN_NAME)_hold.rpt
