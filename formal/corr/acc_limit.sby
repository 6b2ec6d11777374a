# ==============================================================================
# acc_limit.sby : no accumulator overflow over the longest integration
# ==============================================================================
#
# saturate   k-induction of depth 2: a step moves an accumulator by at most
#            one full-scale product, so it never wraps, for any number of
#            samples
# limit      k-induction of depth 2: within 618,666 samples, the longest
#            integration at the lower rate clamp, no accumulator passes
#            195,480 per sample and none saturates, given the step bound
#            that the saturate task proves

[tasks]
saturate
limit

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
saturate: read_slang -f files.f --top dwk_corr_acc_prove -G LIMIT=0
limit: read_slang -f files.f --top dwk_corr_acc_prove
prep -top dwk_corr_acc_prove
# The carrier table becomes logic, because a ROM would be free state in induction
memory_map

[files]
../../rtl/dwk_pkg.sv
../../rtl/corr/dwk_corr_cos.sv
../../rtl/corr/dwk_corr_carrier.sv
../../rtl/corr/dwk_corr_acc.sv
dwk_corr_carrier_props.sv
dwk_corr_acc_props.sv
dwk_corr_acc_prove.sv

[file files.f]
dwk_pkg.sv
dwk_corr_cos.sv
dwk_corr_carrier.sv
dwk_corr_acc.sv
dwk_corr_carrier_props.sv
dwk_corr_acc_props.sv
dwk_corr_acc_prove.sv
