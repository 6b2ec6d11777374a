+incdir+dv/unit
rtl/dwk_pkg.sv
rtl/if/dwk_bus_if.sv
rtl/if/dwk_commit_if.sv
rtl/if/dwk_loop_if.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/trk/trk.f
-f rtl/trk/trk_chk.f
dv/unit/trk/tb_trk.sv
