// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The clock gate's enable latch is the intended latch of the design
lint_off -rule LATCH -file "*rtl/pyl_clk_gate.sv"

// The package holds every shared constant and not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/pyl_pkg.sv"

// Assertions read the reset in their disable clause, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*rst_ni*"

// The transaction layer's package holds every shared constant and not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/pyl_tl_pkg.sv"

// The slot stream calls a cut message an abort; Verilator renames the C++ symbol itself
lint_off -rule SYMRSVDWORD -file "*rtl/pyl_tl_pkg.sv" -match "*abort*"
