# Setup timing of one part at the slow corner, then its timing model for the joined top

source [file join [file dirname [info script]] sta_netlist.tcl]

write_timing_model -library_name $::env(DESIGN_NAME)_wc \
  $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_wc.lib
