+incdir+rtl/common
rtl/code/dwk_code_gen_chk.sv
rtl/code/dwk_code_mem_chk.sv
rtl/code/dwk_code_window_chk.sv
rtl/code/dwk_code_sram_chk.sv
rtl/code/dwk_code_ctrl_chk.sv
rtl/code/dwk_code_chk.sv
rtl/code/dwk_code_binds.sv
