+incdir+rtl/common
rtl/common/dwk_fifo_chk.sv
rtl/common/dwk_ram_1p_chk.sv
rtl/common/dwk_ram_2p_chk.sv
rtl/common/dwk_reset_tree_chk.sv
rtl/common/dwk_common_binds.sv
