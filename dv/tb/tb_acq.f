+incdir+dv/tb
dv/tb/tb_acq.sv
