# Sign-off figures of a finished layout, read back by syn/pnr_check.py

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/7_pnr_report.txt w]

# Cells and area
# Fillers, tap cells and decaps are left out because they carry no logic. The resizer names its
# hold buffers hold<N>, which gives their count.
set cells 0
set hold_buffers 0
set area 0.0
set microns [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} } {
    continue
  }
  if { [string match -nocase {*FILLER*} [$master getName]]
       || [string match -nocase {*DECAP*} [$master getName]]
       || [string match -nocase {*TAPCELL*} [$master getName]] } {
    continue
  }
  incr cells
  if { [regexp {^hold[0-9]+$} [$inst getName]] } {
    incr hold_buffers
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $microns / $microns }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $microns / $microns }]
puts $report "cells $cells"
puts $report "hold_buffers $hold_buffers"
puts $report "cell_area_um2 [format %.2f $area]"
puts $report "die_area_um2 [format %.2f $die_area]"

# Routing
# A signal net with two or more pins must carry a routed wire. Power nets are special nets and
# are routed by the PDN step, not by the detailed router.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    puts $report "unrouted_net [$net getName]"
  }
}
puts $report "routed_nets $nets"
puts $report "unrouted_nets $unrouted"

# Slack per clock and corner
# A clock that captures no constrained path is written as none, which the check treats as a
# failure.
foreach clock [all_clocks] {
  set name [get_name $clock]
  foreach {check delay} {setup max hold min} {
    foreach corner {WC BC} {
      set paths [find_timing_paths -path_delay $delay -corner $corner -to $clock \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      set worst none
      foreach path $paths {
        set slack [get_property $path slack]
        if { $worst == "none" || $slack < $worst } {
          set worst $slack
        }
      }
      if { $worst != "none" } {
        set worst [format %.1f $worst]
      }
      puts $report "slack $name $check $corner $worst"
    }
  }
}

close $report

# Worst paths for the log
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $::env(REPORTS_DIR)/7_pnr_setup_wc.txt
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $::env(REPORTS_DIR)/7_pnr_hold_bc.txt

# Clock crossings, worst bounded path each way
set crossings $::env(REPORTS_DIR)/7_pnr_crossings.txt
close [open $crossings w]
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if { $launch != $capture } {
      report_checks -path_delay max -corner WC -from $launch -to $capture \
        -format full_clock_expanded -digits 1 >> $crossings
    }
  }
}

puts [exec cat $::env(REPORTS_DIR)/7_pnr_report.txt]
