+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_regs.sv
rtl/pyl_pwr_mgr_timer.sv
rtl/pyl_pwr_mgr_width.sv
rtl/pyl_pwr_mgr.sv
dv/unit/pwr_mgr/tb_pwr_mgr.sv
