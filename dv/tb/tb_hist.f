+incdir+dv/tb
dv/tb/tb_hist.sv
