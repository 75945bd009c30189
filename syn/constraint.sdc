# =============================================================================
# constraint.sdc : Timing constraints for the 333 MHz link clock
# =============================================================================

set clk_period 3000

# Top-level ports, and the unit ports wired straight to them
set top_input_delay_max   900
set top_input_delay_min   100
set top_output_delay_max  900
set top_output_delay_min  0

# Unit-to-unit ports. The driver keeps 900 ps from its clock to the port and
# the receiver 1,800 ps from the port to its register, which leaves 300 ps of
# the 3,000 ps period for the wire and the clock skew between two unit
# layouts. A path through a unit from input to output gets
# 3,000 - 1,200 - 2,100 = -300 ps, so any such path fails the unit's own layout.
# These delays count from the clock as it reaches the unit's own registers (the
# reference pin below), since the clock tree of the assembled design brings
# every unit's registers to one arrival time. A unit output must not change
# before its own clock edge, and a unit input may change from it on.
set unit_input_delay_max  1200
set unit_input_delay_min  0
set unit_output_delay_max 2100
set unit_output_delay_min 0

# The transaction layer's list is kept apart, because its link_up_i is a
# top-level port there but a unit-to-unit port in the link's units
if { [string match pyl_tl* $::env(DESIGN_NAME)] } {
  set top_port_patterns {
    rst_ni psel_i penable_i paddr_i pwrite_i pwdata_i pstrb_i pprot_i prdata_o
    pready_o pslverr_o irq_o s_axi_* m_axi_* tx_axis_* rx_axis_* link_up_i
    aw_valid_* aw_ready_* aw_i aw_o w_valid_* w_ready_* w_i w_o b_valid_* b_ready_* b_i b_o
    ar_valid_* ar_ready_* ar_i ar_o r_valid_* r_ready_* r_i r_o
  }
} else {
  set top_port_patterns {
    rst_ni s_axis_* m_axis_* phy_* psel_i penable_i paddr_i pwrite_i pwdata_i pstrb_i
    pprot_i prdata_o pready_o pslverr_o irq_o
  }
}

# Unit ports that match a top-level pattern but also feed another unit, as
# pairs of unit and port. They get the unit-to-unit delays in their own unit's
# layout and stay top-level ports when the whole link is timed. The lane
# enables also drive lane_en_i of pyl_lane_tx.
set shared_port_patterns {
  pyl_pwr_mgr phy_lane_en_o
}

# =============================================================================
# Clock
# =============================================================================
create_clock -name clk -period $clk_period [get_ports clk_i]

# =============================================================================
# Ports
# =============================================================================
set data_inputs [all_inputs -no_clocks]
set all_outs    [all_outputs]

# Unit ports that also feed another unit
set shared_ports {}
foreach {unit pattern} $shared_port_patterns {
  if { $unit eq $::env(DESIGN_NAME) } {
    foreach port [get_ports -quiet $pattern] {
      lappend shared_ports [get_full_name $port]
    }
  }
}

# Top-level ports of pyl_link and unit ports wired straight to them
set top_ports {}
foreach pattern $top_port_patterns {
  foreach port [get_ports -quiet $pattern] {
    set name [get_full_name $port]
    if { [lsearch -exact $shared_ports $name] < 0 } {
      lappend top_ports $name
    }
  }
}

# Clock pin of one register, the reference of the unit-to-unit delays. It is
# the ideal clock until clock tree synthesis and the propagated arrival after.
set reference_pin {}
foreach register [all_registers -edge_triggered] {
  set clock_pins [get_pins -quiet -of_objects $register -filter "is_clock==1"]
  if { [llength $clock_pins] > 0 } {
    set reference_pin [lindex $clock_pins 0]
    break
  }
}

foreach port $data_inputs {
  if { [lsearch -exact $top_ports [get_full_name $port]] >= 0 } {
    set_input_delay -clock clk -max $top_input_delay_max $port
    set_input_delay -clock clk -min $top_input_delay_min $port
  } elseif { $reference_pin ne {} } {
    set_input_delay -clock clk -max $unit_input_delay_max -reference_pin $reference_pin $port
    set_input_delay -clock clk -min $unit_input_delay_min -reference_pin $reference_pin $port
  } else {
    set_input_delay -clock clk -max $unit_input_delay_max $port
    set_input_delay -clock clk -min $unit_input_delay_min $port
  }
}

foreach port $all_outs {
  if { [lsearch -exact $top_ports [get_full_name $port]] >= 0 } {
    set_output_delay -clock clk -max $top_output_delay_max $port
    set_output_delay -clock clk -min $top_output_delay_min $port
  } elseif { $reference_pin ne {} } {
    set_output_delay -clock clk -max $unit_output_delay_max -reference_pin $reference_pin $port
    set_output_delay -clock clk -min $unit_output_delay_min -reference_pin $reference_pin $port
  } else {
    set_output_delay -clock clk -max $unit_output_delay_max $port
    set_output_delay -clock clk -min $unit_output_delay_min $port
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $all_outs
