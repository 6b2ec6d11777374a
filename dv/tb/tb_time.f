+incdir+dv/tb
dv/tb/tb_time_checks.sv
dv/tb/tb_time.sv
