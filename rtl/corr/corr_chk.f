+incdir+rtl/common
rtl/corr/dwk_corr_chk.sv
rtl/corr/dwk_corr_chan_chk.sv
rtl/corr/dwk_corr_acc_chk.sv
rtl/corr/dwk_corr_binds.sv
