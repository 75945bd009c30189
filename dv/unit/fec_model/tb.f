+incdir+rtl
+incdir+dv/tb
rtl/pyl_pkg.sv
dv/tb/pyl_tb_fec_pkg.sv
dv/unit/fec_model/tb_fec_model.sv
