# Final checks for the layout table

set report_dir $::env(REPORTS_DIR)

# Write the worst paths of setup at the slow corner and of hold at the fast one
report_checks -path_delay max -corner WC -group_path_count 20 -format end > $report_dir/6_setup_WC.rpt
report_checks -path_delay min -corner BC -group_path_count 20 -format end > $report_dir/6_hold_BC.rpt
report_checks -path_delay max -corner WC -group_path_count 5 -format full > $report_dir/6_setup_WC_paths.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format full > $report_dir/6_hold_BC_paths.rpt

# Count the signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $report_dir/6_unrouted.rpt w]
puts $channel "unrouted_nets $unrouted"
close $channel
