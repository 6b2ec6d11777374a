+incdir+dv/unit
+incdir+dv/unit/code
rtl/dwk_pkg.sv
rtl/if/dwk_time_if.sv
rtl/if/dwk_chan_if.sv
rtl/if/dwk_bus_if.sv
rtl/if/dwk_fill_if.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/code/code.f
-f rtl/code/code_chk.f
dv/unit/code/tb_code_sram.sv
