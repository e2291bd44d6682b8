# Setup report at the slow corner, shared by the OpenROAD and the OpenSTA timing

# Only data pins are timed because the reset nets stay unbuffered until placement
set sta_recovery_removal_checks_enabled 0

# Path groups
set inputs [all_inputs -no_clocks]
set registers [all_registers]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg -from $inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name in2out -from $inputs -to [all_outputs]

# Unit of a pin or port, as far as the second u_ instance below the top. A register keeps the
# dotted path of its hierarchy in its name, and a port belongs to the top.
proc unit_of { name } {
  regsub {/[^/]*$} $name {} cell
  if { $cell == $name } {
    return top
  }
  set unit {}
  set units 0
  foreach part [lrange [split $cell ./] 0 end-1] {
    lappend unit $part
    if { [string match u_* $part] && [incr units] == 2 } {
      break
    }
  }
  if { [llength $unit] == 0 } {
    return top
  }
  return [join $unit .]
}

proc path_line { path } {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "slack [format %.1f [get_property $path slack]] from $start to $end"
}

proc unit_line { path } {
  set start [unit_of [get_full_name [get_property $path startpoint]]]
  set end [unit_of [get_full_name [get_property $path endpoint]]]
  return "slack [format %.1f [get_property $path slack]] units $start -> $end"
}

set report [open $::env(REPORTS_DIR)/sta_wc.txt w]

# Summary
set cells [design_cells]
set worst [format %.1f [sta::worst_slack -max -corner WC]]
set tns [format %.1f [sta::total_negative_slack -max -corner WC]]
puts $report "top $::env(DESIGN_NAME) cells $cells worst_slack_ps $worst tns_ps $tns"

foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_delay max -corner WC -path_group $group]
  foreach path $paths {
    puts $report "$group [path_line $path]"
  }
}

# Crossings between the clocks, each bounded by the constraints or failing against close edges
set clocks [get_clocks -quiet {clk_i pclk_i}]
if { [llength $clocks] == 2 } {
  foreach {from to} {pclk_i clk_i clk_i pclk_i} {
    set paths [find_timing_paths -path_delay max -corner WC -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
    puts $report "crossing $from to $to paths [llength $paths]"
    foreach path $paths {
      puts $report "crossing [path_line $path]"
    }
  }
}

# Ten worst endpoints, then the units at their ends
set paths [lrange [find_timing_paths -path_delay max -corner WC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack] 0 9]
foreach path $paths {
  puts $report [path_line $path]
}
foreach path $paths {
  puts $report [unit_line $path]
}

# Cell area, in um^2
puts $report "design_area_um2 [format %.1f [design_area_um2]]"
close $report

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $::env(REPORTS_DIR)/sta_wc_paths.txt

puts [exec cat $::env(REPORTS_DIR)/sta_wc.txt]
