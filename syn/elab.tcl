# =============================================================================
# elab.tcl : Yosys structural check of the whole design
# =============================================================================

# Design under check, the link unless ELAB_TOP names the transaction layer
set top pyl_link
if { [info exists ::env(ELAB_TOP)] } {
  set top $::env(ELAB_TOP)
}
switch $top {
  pyl_link {
    set file_list rtl/pyl_link.f
    set units {
      pyl_tx_packer pyl_retry pyl_link_ctrl pyl_tx_encoder pyl_lane_tx pyl_lane_rx
      pyl_rx_decoder pyl_rx_tracker pyl_rx_unpacker pyl_pwr_mgr pyl_regs
    }
    set gates 10
  }
  pyl_tl {
    set file_list rtl/pyl_tl.f
    set units {pyl_tl_req pyl_tl_tx pyl_tl_rx pyl_tl_cpl pyl_tl_regs}
    set gates 5
  }
  default {
    error "elab: unknown top $top"
  }
}
set sequential {$dff,$adff,$dffe,$adffe,$sdff,$sdffe,$aldff,$dlatch}
set build_dir  build/elab/$top
file mkdir $build_dir

yosys read_slang -Irtl -f $file_list --top $top --keep-hierarchy
yosys hierarchy -check -top $top
yosys proc

# =============================================================================
# Latches
# =============================================================================
# Only the clock gates hold a latch
yosys select -assert-count $gates t:\$dlatch
yosys select -assert-count $gates pyl_clk_gate*/t:\$dlatch

# =============================================================================
# Paths through a unit
# =============================================================================
# Units stay whole, everything below them is flattened into them. A unit output
# whose fan-in cone reaches a unit input without passing a register would let a
# path cross two unit boundaries, which the unit-by-unit layout never times.
foreach unit $units {
  yosys setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
yosys flatten
yosys opt_clean

set report [open $build_dir/crossings.txt w]
set crossings 0
foreach unit $units {
  yosys tee -q -o $build_dir/select.txt select -list "$unit\$*/o:*"
  set channel [open $build_dir/select.txt]
  set outputs [split [string trim [read $channel]] "\n"]
  close $channel
  if { [llength $outputs] == 0 } {
    error "elab: no outputs found for $unit"
  }
  foreach output $outputs {
    yosys select -set cone $output %ci*:-$sequential
    yosys tee -q -o $build_dir/select.txt select -list @cone "$unit\$*/i:*" %i
    set channel [open $build_dir/select.txt]
    set inputs [string trim [read $channel]]
    close $channel
    if { $inputs != "" } {
      regsub -all {[^ \n]*/} $inputs {} inputs
      puts $report "$unit [lindex [split $output /] end] <- [join [split $inputs "\n"] { }]"
      incr crossings
    }
  }
}
puts $report "unit outputs with a combinational path from a unit input: $crossings"
close $report
if { $crossings > 0 } {
  error "elab: $crossings unit outputs depend combinationally on unit inputs, see $build_dir/crossings.txt"
}

# =============================================================================
# Undriven, multiply driven and combinational loops
# =============================================================================
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys opt_clean
yosys tee -o $build_dir/check.log check -noinit
yosys check -assert -noinit
yosys log "elab: $top clean"
