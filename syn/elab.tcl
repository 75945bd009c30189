# =============================================================================
# elab.tcl : Yosys structural check of the whole design
# =============================================================================

yosys read_slang -Irtl -f rtl/pyl_link.f --top pyl_link --keep-hierarchy
yosys hierarchy -check -top pyl_link
yosys proc

# Only the ten clock gates hold a latch
yosys select -assert-count 10 t:\$dlatch
yosys select -assert-count 10 pyl_clk_gate*/t:\$dlatch

yosys flatten
yosys opt_clean

# Undriven, multiply driven and combinational loops
yosys tee -o build/elab/check.log check -noinit
yosys check -assert -noinit
yosys log "elab: pyl_link clean"
