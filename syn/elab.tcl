# =============================================================================
# elab.tcl : Yosys structural check of the whole design
# =============================================================================

yosys read_slang -Irtl -f rtl/pyl_link.f --top pyl_link
yosys hierarchy -check -top pyl_link
yosys proc

# Only the clock gate may hold a latch
yosys select -assert-count 1 pyl_clk_gate/t:\$dlatch
yosys select -assert-none */t:\$dlatch pyl_clk_gate/t:\$dlatch %d

yosys flatten
yosys opt_clean

# Undriven, multiply driven and combinational loops
yosys check -assert -noinit
yosys log "elab: pyl_link clean"
