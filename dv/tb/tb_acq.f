dv/tb/tb_acq.sv
