dv/tb/tb_hist.sv
