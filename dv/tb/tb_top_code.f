dv/tb/tb_code_checks.sv
dv/tb/tb_code_wait.sv
dv/tb/tb_top_code.sv
