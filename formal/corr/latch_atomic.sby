# ==============================================================================
# latch_atomic.sby : epoch latch of every channel in one cycle
# ==============================================================================
#
# prove   k-induction of depth 3 over three channels of one band, every input
#         free but for the tick spacing and an epoch only in a tick cycle

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -f files.f --top dwk_corr_latch_prove -G NUM_CHANNELS=3
prep -top dwk_corr_latch_prove
# The carrier table becomes logic, because a ROM would be free state in induction
memory_map

[files]
../../rtl/dwk_pkg.sv
../../rtl/if/dwk_time_if.sv
../../rtl/if/dwk_chan_if.sv
../../rtl/if/dwk_commit_if.sv
../../rtl/if/dwk_loop_if.sv
../../rtl/if/dwk_latch_if.sv
../../rtl/if/dwk_bus_if.sv
../../rtl/corr/dwk_corr_cos.sv
../../rtl/corr/dwk_corr_carrier.sv
../../rtl/corr/dwk_corr_acc.sv
../../rtl/corr/dwk_corr_chan.sv
../../rtl/corr/dwk_corr.sv
dwk_corr_latch_props.sv
dwk_corr_chan_latch_props.sv
dwk_corr_latch_prove.sv

[file files.f]
dwk_pkg.sv
dwk_time_if.sv
dwk_chan_if.sv
dwk_commit_if.sv
dwk_loop_if.sv
dwk_latch_if.sv
dwk_bus_if.sv
dwk_corr_cos.sv
dwk_corr_carrier.sv
dwk_corr_acc.sv
dwk_corr_chan.sv
dwk_corr.sv
dwk_corr_latch_props.sv
dwk_corr_chan_latch_props.sv
dwk_corr_latch_prove.sv
