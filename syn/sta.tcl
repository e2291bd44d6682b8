# Setup timing of the synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Only data pins are timed because the reset nets stay unbuffered until placement
set sta_recovery_removal_checks_enabled 0

# Path groups
set inputs [all_inputs -no_clocks]
set registers [all_registers]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg -from $inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name in2out -from $inputs -to [all_outputs]

proc path_line { path } {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "slack [format %.1f [get_property $path slack]] from $start to $end"
}

set report [open $::env(REPORTS_DIR)/sta_wc.txt w]

# Summary
set cells [llength [get_cells *]]
set worst [format %.1f [sta::worst_slack -max -corner WC]]
set tns [format %.1f [sta::total_negative_slack -max -corner WC]]
puts $report "top $::env(DESIGN_NAME) cells $cells worst_slack_ps $worst tns_ps $tns"

foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_delay max -corner WC -path_group $group]
  foreach path $paths {
    puts $report "$group [path_line $path]"
  }
}

# Ten worst endpoints
set paths [find_timing_paths -path_delay max -corner WC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path [lrange $paths 0 9] {
  puts $report [path_line $path]
}
close $report

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $::env(REPORTS_DIR)/sta_wc_paths.txt
report_design_area >> $::env(REPORTS_DIR)/sta_wc.txt

puts [exec cat $::env(REPORTS_DIR)/sta_wc.txt]
