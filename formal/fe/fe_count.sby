# ==============================================================================
# fe_count.sby : 64-bit sample count and tick phase
# ==============================================================================
#
# prove   k-induction of depth 6: the count steps once a tick from zero and
#         wraps, and the tick falls on phase zero

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang dwk_pkg.sv dwk_time_if.sv dwk_bus_if.sv dwk_dec_if.sv dwk_fe_dec.sv dwk_fe_hist.sv dwk_fe.sv dwk_fe_count_props.sv dwk_fe_count_prove.sv --top dwk_fe_count_prove
prep -top dwk_fe_count_prove

[files]
../../rtl/dwk_pkg.sv
../../rtl/if/dwk_time_if.sv
../../rtl/if/dwk_bus_if.sv
../../rtl/if/dwk_dec_if.sv
../../rtl/fe/dwk_fe_dec.sv
../../rtl/fe/dwk_fe_hist.sv
../../rtl/fe/dwk_fe.sv
dwk_fe_count_props.sv
dwk_fe_count_prove.sv
