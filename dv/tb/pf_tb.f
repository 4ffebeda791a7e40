+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/pf_tb_pkg.sv
dv/tb/pf_tb_port_checks.sv
dv/tb/pf_tb_cover.sv
dv/tb/pf_tb.sv
