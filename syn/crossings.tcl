# =============================================================================
# crossings.tcl : Timed paths that pass through a unit
# =============================================================================

# Runs in OpenSTA on the hierarchical netlist of synthesis, where every unit
# is still an instance with ports. A path through a unit input and then a unit
# output of the same unit crosses at least two unit boundaries.

set report_file $::env(CROSSINGS_REPORT)

define_corners WC
foreach lib_file $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib_file
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# Register or port name with bit and cell suffixes removed
proc signal_of { name } {
  regsub {/[A-Z]+[0-9]*$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\\} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

set out   [open $report_file w]
set count 0
set units [get_cells -quiet u_*]

foreach unit $units {
  set name    [get_full_name $unit]
  set inputs  {}
  set outputs {}
  foreach pin [get_pins -of_objects $unit] {
    set port [lindex [split [get_full_name $pin] /] end]
    if { $port == "clk_i" } {
      continue
    }
    if { [get_property $pin direction] == "input" } {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
  if { [llength $inputs] == 0 || [llength $outputs] == 0 } {
    continue
  }
  set paths [find_timing_paths -path_delay max -through $inputs -through $outputs \
    -group_path_count 2000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  set seen {}
  foreach path_end $paths {
    set key "[signal_of [get_full_name [get_property $path_end startpoint]]] ->\
      [signal_of [get_full_name [get_property $path_end endpoint]]]"
    if { [lsearch -exact $seen $key] < 0 } {
      lappend seen $key
    }
  }
  foreach key $seen {
    puts $out [format "%-16s %s" $name $key]
  }
  incr count [llength $seen]
}
puts $out "units checked [llength $units]"
puts $out "paths through a unit $count"

close $out
