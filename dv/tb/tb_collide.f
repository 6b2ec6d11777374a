+incdir+dv/tb
dv/tb/tb_collide.sv
