rtl/code/dwk_code_pkg.sv
rtl/code/dwk_code_gen.sv
rtl/code/dwk_code_mem.sv
rtl/code/dwk_code_window.sv
rtl/code/dwk_code_tap.sv
rtl/code/dwk_code_chan.sv
rtl/code/dwk_code_sram.sv
rtl/code/dwk_code_ctrl.sv
rtl/code/dwk_code.sv
