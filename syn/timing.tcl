# =============================================================================
# timing.tcl : Cell counts and timing at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage       $::env(TIMING_STAGE)
set report_file $::env(TIMING_REPORT)
set path_count  10

if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}

set block [ord::get_db_block]
set out   [open $report_file.tmp w]

proc section { channel title } {
  puts $channel ""
  puts $channel "== $title"
}

# Unit of an instance, from its first hierarchy level
proc unit_of { name } {
  set parts [split $name /]
  if { [llength $parts] < 2 } {
    return "(top)"
  }
  return [lindex $parts 0]
}

proc unit_of_pin { name } {
  return [unit_of [join [lrange [split $name /] 0 end-1] /]]
}

# Register or port name with bit and cell suffixes removed
proc signal_of { name } {
  regsub {/[A-Z]+[0-9]*$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\\} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

puts $out "design $::env(DESIGN_NAME), stage $stage, clock period [get_property [get_clocks clk] period] ps"

# =============================================================================
# Cell counts
# =============================================================================
array set cells  {}
array set macros {}
array set flops  {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]] } {
    continue
  }
  set unit [unit_of [$inst getName]]
  incr cells($unit)
  if { [$master isBlock] } {
    incr macros($unit)
  }
}
foreach register [all_registers -cells] {
  incr flops([unit_of [get_full_name $register]])
}

section $out cells
puts $out [format "%-20s %10s %10s %8s" unit cells sequential macros]
set total_cells 0
foreach unit [lsort [array names cells]] {
  set unit_flops  [expr { [info exists flops($unit)] ? $flops($unit) : 0 }]
  set unit_macros [expr { [info exists macros($unit)] ? $macros($unit) : 0 }]
  puts $out [format "%-20s %10d %10d %8d" $unit $cells($unit) $unit_flops $unit_macros]
  incr total_cells $cells($unit)
}
puts $out [format "%-20s %10d" total $total_cells]

# =============================================================================
# Slack at each corner
# =============================================================================
# Ports and nets are buffered before placement, because synthesis leaves
# high fanouts such as the reset and the wide load enables on one driver.
if { $stage == "synth" } {
  buffer_ports
  repair_design -pre_placement
} else {
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

proc corner_summary { channel scene min_max } {
  set ends [find_timing_paths -path_delay $min_max -scenes $scene \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set worst 0.0
  set total 0.0
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    set total [expr { $total + $slack }]
    if { $slack < $worst } {
      set worst $slack
    }
  }
  set first [find_timing_paths -path_delay $min_max -scenes $scene -sort_by_slack]
  if { [llength $first] > 0 } {
    set worst [get_property [lindex $first 0] slack]
  }
  puts $channel [format "worst slack %10.1f ps" $worst]
  puts $channel [format "total negative %10.1f ps" $total]
  puts $channel [format "failing endpoints %10d" [llength $ends]]
  return $worst
}

set signoff 1
foreach scene {WC BC} {
  foreach {check min_max} {setup max hold min} {
    section $out ${check}_$scene
    set worst [corner_summary $out $scene $min_max]
    if { $worst < 0 } {
      set signoff 0
    }
  }
}

# =============================================================================
# Worst setup slack per unit
# =============================================================================
set worst_ends [find_timing_paths -path_delay max -scenes WC \
  -group_path_count 200000 -endpoint_path_count 1 -sort_by_slack]

array set unit_slack {}
array set unit_end   {}
foreach path_end $worst_ends {
  set endpoint [get_full_name [get_property $path_end endpoint]]
  set unit     [unit_of_pin $endpoint]
  if { ![info exists unit_slack($unit)] } {
    set unit_slack($unit) [get_property $path_end slack]
    set unit_end($unit)   $endpoint
  }
}

section $out units
puts $out [format "%-20s %10s  %s" unit slack endpoint]
foreach unit [lsort [array names unit_slack]] {
  puts $out [format "%-20s %10.1f  %s" $unit $unit_slack($unit) $unit_end($unit)]
}

# =============================================================================
# Worst paths, one per pair of signals
# =============================================================================
# Cells between launch and capture, with buffers counted apart
proc path_depth { path_end } {
  set logic   0
  set buffers 0
  set points  [get_property $path_end points]
  foreach point [lrange $points 1 end-1] {
    set pin  [get_property $point pin]
    set inst [$pin instance]
    if { [get_property $pin direction] != "output" || [get_name $inst] == $::env(DESIGN_NAME) } {
      continue
    }
    if { [string match BUF* [get_property $inst ref_name]] } {
      incr buffers
    } else {
      incr logic
    }
  }
  if { [llength [get_ports -quiet [get_full_name [get_property $path_end startpoint]]]] == 0 } {
    incr logic -1
  }
  return "$logic+$buffers"
}

# Named nets along a path, to find it in the RTL
proc path_signals { path_end } {
  set names {}
  set points [get_property $path_end points]
  foreach point [lrange $points 1 end-1] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] != "output" } {
      continue
    }
    set net [$pin net]
    if { $net == "NULL" } {
      continue
    }
    set name [get_full_name $net]
    set leaf [lindex [split $name /] end]
    if { [regexp {^(_[0-9]+_|net[0-9]+|split[0-9]+|gain[0-9]+)$} $leaf] } {
      continue
    }
    if { [lindex $names end] != $name } {
      lappend names $name
    }
  }
  return $names
}

# Worst paths, one for each pair of start and end signals
proc list_paths { channel path_ends count } {
  puts $channel "depth is logic cells + buffers, launch register excluded"
  puts $channel [format "%10s %7s  %s -> %s" slack depth startpoint endpoint]
  set seen {}
  set listed 0
  foreach path_end $path_ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end   [get_full_name [get_property $path_end endpoint]]
    set key   "[signal_of $start] [signal_of $end]"
    if { [lsearch -exact $seen $key] >= 0 } {
      continue
    }
    lappend seen $key
    puts $channel [format "%10.1f %7s  %s -> %s" [get_property $path_end slack] \
      [path_depth $path_end] $start $end]
    puts $channel [format "%18s  via %s" "" [join [path_signals $path_end] " "]]
    incr listed
    if { $listed == $count } {
      break
    }
  }
}

section $out paths_WC
list_paths $out $worst_ends $path_count

section $out registers_WC
set register_ends [find_timing_paths -path_delay max -scenes WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
list_paths $out $register_ends $path_count

# =============================================================================
# Paths through a unit, on the hierarchical netlist of synthesis
# =============================================================================
# Unit layouts time each unit alone, so a path that enters and leaves one unit
# is never timed after placement. The list must be empty.
if { $stage == "synth" } {
  set crossings_file $report_file.crossings
  file delete -force $crossings_file
  set ::env(CROSSINGS_REPORT) $crossings_file
  exec sta -no_splash -exit [file join [file dirname [info script]] crossings.tcl] \
    > $report_file.crossings.log 2>@1
  set channel [open $crossings_file r]
  set crossings [read $channel]
  close $channel
  if { ![regexp {paths through a unit ([0-9]+)} $crossings -> crossing_count] } {
    error "crossings report has no total"
  }
  section $out crossings
  puts -nonewline $out $crossings
  if { $crossing_count > 0 } {
    set signoff 0
  }
}

section $out detail_WC
close $out
report_checks -path_delay max -scenes WC -group_path_count 3 -fields {fanout} \
  -format full >> $report_file.tmp

# =============================================================================
# Routing and DRC after layout
# =============================================================================
if { $stage != "synth" } {
  set drc_count 0
  set channel   [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
  foreach line [split [read $channel] "\n"] {
    if { [string match "violation type*" [string trim $line]] } {
      incr drc_count
    }
  }
  close $channel
  set routed [design_is_routed]

  set core     [$block getCoreArea]
  set dbu      [$block getDbUnitsPerMicron]
  set core_um2 [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]

  set out [open $report_file.tmp a]
  section $out layout
  puts $out [format "core area %.1f um2" $core_um2]
  puts $out "router DRC violations $drc_count"
  puts $out "all nets routed $routed"
  if { $signoff && $drc_count == 0 && $routed } {
    puts $out "signoff clean"
  }
  close $out
}

file rename -force $report_file.tmp $report_file
