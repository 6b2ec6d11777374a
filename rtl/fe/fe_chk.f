+incdir+rtl/common
rtl/fe/dwk_fe_chk.sv
rtl/fe/dwk_fe_acq_chk.sv
rtl/fe/dwk_fe_binds.sv
