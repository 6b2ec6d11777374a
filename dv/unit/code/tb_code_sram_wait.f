+incdir+dv/unit
rtl/dwk_pkg.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/code/code.f
-f rtl/code/code_chk.f
dv/unit/code/tb_code_sram_wait.sv
