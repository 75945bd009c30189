+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_retry_pick.sv
rtl/pyl_retry.sv
rtl/pyl_link_ctrl.sv
dv/unit/retry/tb_retry.sv
formal/pyl_sva_retry.sv
