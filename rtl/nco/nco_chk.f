+incdir+rtl/common
rtl/nco/dwk_nco_chk.sv
rtl/nco/dwk_nco_chan_chk.sv
rtl/nco/dwk_nco_binds.sv
