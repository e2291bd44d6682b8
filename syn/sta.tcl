# Setup timing of the synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

proc design_cells { } {
  return [llength [[ord::get_db_block] getInsts]]
}

proc design_area_um2 { } {
  return [expr { [rsz::design_area] * 1e12 }]
}

source [file join [file dirname [info script]] sta_report.tcl]
