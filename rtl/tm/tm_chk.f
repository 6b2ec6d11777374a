+incdir+rtl/common
rtl/tm/dwk_tm_chk.sv
rtl/tm/dwk_tm_binds.sv
