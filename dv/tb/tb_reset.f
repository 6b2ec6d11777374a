+incdir+dv/tb
dv/tb/tb_reset.sv
