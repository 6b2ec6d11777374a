+incdir+dv/unit
rtl/dwk_pkg.sv
rtl/if/dwk_time_if.sv
rtl/if/dwk_bus_if.sv
rtl/if/dwk_dec_if.sv
rtl/if/dwk_fill_if.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
rtl/code/dwk_code_gen.sv
rtl/corr/dwk_corr_wipe.sv
-f rtl/acq/acq.f
-f rtl/acq/acq_chk.f
dv/unit/acq/tb_acq_smoke.sv
