+incdir+rtl/common
rtl/acq/dwk_acq_chk.sv
rtl/acq/dwk_acq_binds.sv
