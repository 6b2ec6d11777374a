+incdir+dv/tb
dv/tb/tb_acq_top.sv
