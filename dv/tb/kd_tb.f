dv/tb/kd_tb_if.sv
dv/tb/kd_tb_pkg.sv
dv/tb/kd_tb.sv
