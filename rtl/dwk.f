rtl/dwk_pkg.sv
rtl/if/dwk_time_if.sv
rtl/if/dwk_bus_if.sv
rtl/if/dwk_commit_if.sv
rtl/if/dwk_loop_if.sv
rtl/if/dwk_latch_if.sv
rtl/if/dwk_chan_if.sv
rtl/if/dwk_dec_if.sv
rtl/if/dwk_fill_if.sv
-f rtl/common/common.f
-f rtl/fe/fe.f
-f rtl/nco/nco.f
-f rtl/code/code.f
-f rtl/corr/corr.f
rtl/band/dwk_band.sv
-f rtl/trk/trk.f
-f rtl/acq/acq.f
-f rtl/tm/tm.f
-f rtl/regs/regs.f
rtl/dwk_top.sv
