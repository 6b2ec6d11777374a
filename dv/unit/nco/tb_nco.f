+incdir+dv/unit
rtl/dwk_pkg.sv
rtl/if/dwk_time_if.sv
rtl/if/dwk_chan_if.sv
rtl/if/dwk_loop_if.sv
-f rtl/nco/nco.f
-f rtl/nco/nco_chk.f
dv/unit/nco/tb_nco.sv
