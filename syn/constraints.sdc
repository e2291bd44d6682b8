# Butuan-PF constraints for the whole block and for single units, times in ps

# The flow takes the ABC target from the first clk_period line
set clk_period 2268
set apb_period 10000

# Clocks
create_clock -name clk_i -period $clk_period [get_ports clk_i]

set apb_clock_port [get_ports -quiet pclk_i]
if { [llength $apb_clock_port] > 0 } {
  create_clock -name pclk_i -period $apb_period $apb_clock_port
}

# Clock uncertainty. The setup figure covers PLL jitter and the skew the clock tree leaves
# between two flops, the hold figure the skew alone. The APB clock is slower and gets more jitter
# margin.
set_clock_uncertainty -setup 40 [get_clocks clk_i]
set_clock_uncertainty -hold 10 [get_clocks clk_i]
if { [llength $apb_clock_port] > 0 } {
  set_clock_uncertainty -setup 100 [get_clocks pclk_i]
  set_clock_uncertainty -hold 10 [get_clocks pclk_i]
}

# Port groups
set apb_names {presetn_i psel_i penable_i pwrite_i paddr_i pwdata_i prdata_o pready_o pslverr_o}

proc bpf_apb_port { port } {
  global apb_names
  regsub {\[.*$} [get_full_name $port] {} base
  return [expr { [lsearch -exact $apb_names $base] >= 0 }]
}

set core_inputs {}
set apb_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [bpf_apb_port $port] } { lappend apb_inputs $port } else { lappend core_inputs $port }
}

set core_outputs {}
set apb_outputs {}
foreach port [all_outputs] {
  if { [bpf_apb_port $port] } { lappend apb_outputs $port } else { lappend core_outputs $port }
}

# External delays, a maximum and a minimum on every port. The maximum leaves the neighbouring
# block 30 % of the period for its clock-to-q and wiring. The minimum on an input is the
# clock-to-q of a flop right at the port at the fast corner, and on an output it assumes only
# 20 ps of wire beyond the hold time of the receiving flop, so hold on port paths is really
# checked. The APB figures scale with its 10 ns period.
#
# We give the delays from the clock pin of one of our own flops (-reference_pin) rather than from
# the clock port, because the neighbouring flop sits on the same clock tree. Measured from the
# port, a propagated clock would make every input miss hold by the insertion delay of the tree
# and hand every output that much hold slack. With ideal clocks the pin and the port see the same
# edge, so synthesis timing is unchanged. The macros are passed over because the clock tree gives
# them a branch of their own.
proc bpf_reference_pin { clock } {
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    if { ![get_property [get_cells -of_objects $pin] is_memory] } {
      return $pin
    }
  }
  return {}
}

proc bpf_port_delay { kind clock max min ports } {
  if { [llength $ports] == 0 } {
    return
  }
  set reference [bpf_reference_pin $clock]
  set options [list -clock $clock]
  if { [llength $reference] > 0 } {
    lappend options -reference_pin $reference
  }
  set_${kind}_delay {*}$options -max $max $ports
  set_${kind}_delay {*}$options -min $min $ports
}

bpf_port_delay input [get_clocks clk_i] 680 50 $core_inputs
bpf_port_delay output [get_clocks clk_i] 680 20 $core_outputs
if { [llength $apb_clock_port] > 0 } {
  bpf_port_delay input [get_clocks pclk_i] 3000 200 $apb_inputs
  bpf_port_delay output [get_clocks pclk_i] 3000 100 $apb_outputs
}

# Reset inputs assert asynchronously and are released through bpf_reset_sync, and their
# recovery and removal are timed once the reset trees are buffered after placement
set_false_path -from [get_ports -quiet {rst_ni presetn_i}]

# Clock crossings. The clocks are not declared asynchronous, so a crossing that is missing below,
# or a bus whose cells are not found, is timed against the closest pair of edges and fails.

# The first flop of bpf_sync_2ff samples a signal of the other clock domain, so its input has no
# timing relation to the capturing clock
set sync_flops [get_cells -quiet -hierarchical *meta_q*]
if { [llength $sync_flops] > 0 } {
  set_false_path -to $sync_flops
}

# The APB reset is also brought into the core domain by a bpf_reset_sync of clk_i, whose flops it
# resets directly. Their release is asynchronous to clk_i, which that synchronizer resolves.
set apb_reset_core_flops [get_cells -quiet -hierarchical *u_apb_reset_sync*stage_q*]
if { [llength $apb_reset_core_flops] > 0 && [llength $apb_clock_port] > 0 } {
  set_false_path -from [get_clocks pclk_i] -to $apb_reset_core_flops
}

# Likewise the core reset is brought into the APB domain for the completion toggles of the request
# writes, which must outlive an APB reset
set core_reset_apb_flops [get_cells -quiet -hierarchical *u_core_reset_sync*stage_q*]
if { [llength $core_reset_apb_flops] > 0 && [llength $apb_clock_port] > 0 } {
  set_false_path -from [get_clocks clk_i] -to $core_reset_apb_flops
}

# Buses that cross under a four-phase handshake. Each is stable long before its request or
# acknowledge leaves the synchronizer, but its skew must stay within one period of the capturing
# clock, so we bound the data path instead of cutting it. OpenSTA has no -datapath_only, so we
# give set_max_delay -ignore_clock_latency and cut the hold check, which is the same. Yosys
# renames a register after the port it drives, so the patterns take the _q and the _o name.
proc bpf_cells { pattern } {
  return [get_cells -quiet -hierarchical $pattern]
}

proc bpf_bus { from to period } {
  if { [llength $from] > 0 && [llength $to] > 0 } {
    set_max_delay -ignore_clock_latency -from $from -to $to $period
    set_false_path -hold -from $from -to $to
  }
}

if { [llength $apb_clock_port] > 0 } {
  # Shadow set into the commit staging register, and the core read address
  bpf_bus [get_clocks pclk_i] [bpf_cells *u_cfg_ctrl*stage_q*] $clk_period
  bpf_bus [get_clocks pclk_i] [bpf_cells *u_read_bridge*rd_addr_*] $clk_period

  # Core read data, which reaches prdata_o through a multiplexer of the APB side
  bpf_bus [bpf_cells *u_read_bridge*data_*] [get_ports -quiet prdata_o*] $apb_period
}
