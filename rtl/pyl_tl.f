+incdir+rtl
rtl/pyl_tl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_skid.sv
rtl/pyl_tl_req.sv
rtl/pyl_tl_tx.sv
rtl/pyl_tl_rx.sv
rtl/pyl_tl_cpl.sv
rtl/pyl_tl_regs.sv
rtl/pyl_tl.sv
