# ==============================================================================
# latency.sby : busy and done timing of the CORDIC, divider and multiplier
# ==============================================================================
#
# prove   PDR, unbounded: from reset and any pattern of starts, the CORDIC is
#         busy 83 cycles and the divider 85 after their last start, done
#         follows in the next cycle, and a product leaves the multiplier
#         seven cycles after it enters, with its tag

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang dwk_trk_pkg.sv dwk_trk_cordic.sv dwk_trk_div.sv dwk_trk_mult.sv dwk_trk_latency_prove.sv --top dwk_trk_latency_prove
prep -top dwk_trk_latency_prove

[files]
../../rtl/trk/dwk_trk_pkg.sv
../../rtl/trk/dwk_trk_cordic.sv
../../rtl/trk/dwk_trk_div.sv
../../rtl/trk/dwk_trk_mult.sv
dwk_trk_latency_prove.sv
