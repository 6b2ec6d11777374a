rtl/acq/dwk_acq.sv
