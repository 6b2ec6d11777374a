rtl/corr/dwk_corr_wipe.sv
rtl/corr/dwk_corr_cos.sv
rtl/corr/dwk_corr_carrier.sv
rtl/corr/dwk_corr_acc.sv
rtl/corr/dwk_corr_chan.sv
rtl/corr/dwk_corr.sv
