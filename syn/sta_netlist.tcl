# Setup timing of a synthesized netlist at the slow corner with OpenSTA alone

# OpenSTA reads the netlist once and builds no OpenROAD database, which saves about a quarter of
# the peak memory of the OpenROAD timing. Only the slow corner is read because the report is of
# setup alone.
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

# Timing models of parts that the netlist leaves out, one liberty cell for every instance
if { [info exists ::env(SYNTH_PARTS_LIBS)] } {
  foreach lib $::env(SYNTH_PARTS_LIBS) {
    read_liberty -corner WC $lib
  }
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)

# The constraints find registers by patterns over the whole path, as the flat database of
# OpenROAD names them. OpenSTA matches the pattern of get_cells -hierarchical against the name
# within each level instead, which misses a register inside a kept module and leaves its clock
# crossing unbounded, so we match the whole path of every leaf cell here.
rename get_cells sta_get_cells
proc get_cells { args } {
  set options [lrange $args 0 end-1]
  if { [lsearch -exact $options -hierarchical] < 0
       || [llength [lsearch -all -inline -not -regexp $options {^-(quiet|hierarchical)$}]] > 0 } {
    return [sta_get_cells {*}$args]
  }
  set pattern [lindex $args end]
  set cells {}
  set instances [sta::leaf_instance_iterator]
  while { [$instances has_next] } {
    set instance [$instances next]
    if { [string match $pattern [get_full_name $instance]] } {
      lappend cells $instance
    }
  }
  $instances finish
  if { [llength $cells] == 0 && [lsearch -exact $options -quiet] < 0 } {
    sta::sta_warn 1 "get_cells $pattern matched no cell"
  }
  return $cells
}
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

# Cell area as OpenROAD takes it from the LEF. The liberty area equals it for every standard
# cell of ASAP7 but not for the register-file macros, so the macros take the size in their LEF.
proc lef_areas { } {
  set areas [dict create]
  foreach path [concat $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
    set lef [open $path r]
    set macro {}
    while { [gets $lef line] >= 0 } {
      if { [regexp {^\s*MACRO\s+(\S+)} $line -> name] } {
        set macro $name
      } elseif { $macro != {} && [regexp {^\s*SIZE\s+(\S+)\s+BY\s+(\S+)} $line -> width height] } {
        dict set areas $macro [expr { $width * $height }]
        set macro {}
      }
    }
    close $lef
  }
  return $areas
}

# Cells and area, with a timing model counted as the cells and area of its part
proc design_totals { } {
  set cell_figures [dict create]
  dict for {name area} [lef_areas] {
    dict set cell_figures $name [list 1 $area]
  }
  if { [info exists ::env(SYNTH_PARTS_MODEL_FIGURES)] } {
    foreach {name cells area} $::env(SYNTH_PARTS_MODEL_FIGURES) {
      dict set cell_figures $name [list $cells $area]
    }
  }
  set ::design_cells 0
  set ::design_area 0.0
  set instances [sta::leaf_instance_iterator]
  while { [$instances has_next] } {
    set cell [[$instances next] liberty_cell]
    set name [$cell name]
    if { ![dict exists $cell_figures $name] } {
      dict set cell_figures $name [list 1 [get_property $cell area]]
    }
    lassign [dict get $cell_figures $name] cells area
    incr ::design_cells $cells
    set ::design_area [expr { $::design_area + $area }]
  }
  $instances finish
}

# The totals walk every instance once, whichever of the two is asked first
proc design_cells { } {
  if { ![info exists ::design_cells] } {
    design_totals
  }
  return $::design_cells
}

proc design_area_um2 { } {
  if { ![info exists ::design_area] } {
    design_totals
  }
  return $::design_area
}

source [file join [file dirname [info script]] sta_report.tcl]
