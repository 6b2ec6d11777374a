rtl/fe/dwk_fe_dec.sv
rtl/fe/dwk_fe_hist.sv
rtl/fe/dwk_fe.sv
