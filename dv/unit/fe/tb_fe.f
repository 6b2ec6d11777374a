+incdir+dv/unit
rtl/dwk_pkg.sv
rtl/if/dwk_time_if.sv
rtl/if/dwk_bus_if.sv
rtl/if/dwk_dec_if.sv
-f rtl/fe/fe.f
-f rtl/fe/fe_chk.f
dv/unit/fe/tb_fe.sv
