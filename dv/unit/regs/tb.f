+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_regs.sv
dv/unit/regs/tb_regs.sv
