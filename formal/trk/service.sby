# ==============================================================================
# service.sby : a loop request served within one integration
# ==============================================================================
#
# prove   k-induction of depth 16 at two channels of one band: from the
#         arrival of a request to the end of its service takes under 2,000
#         cycles, 1,000 per channel, from any reachable state, including the
#         wait behind the other channel. The CORDIC, divider and multiplier
#         stand in with the timing that latency.sby proves for them. The loop
#         data that only steer branches (sequence numbers, magnitudes and the
#         lock and bump-jump unit) are cut to free values, so every branch is
#         taken either way.

[options]
mode prove
depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -f files.f --top dwk_trk_service_prove -G NUM_BANDS=1 -G NUM_CHANNELS=2
hierarchy -top dwk_trk_service_prove
cutpoint w:u_seq.u_path.u_lock.* w:u_seq.u_path.seq_first w:u_seq.u_path.seq_last w:u_seq.u_path.last_seq w:u_seq.u_path.prompt_magnitude w:u_seq.u_path.early_magnitude
setundef -undriven -anyseq
prep -top dwk_trk_service_prove
memory_map
opt -fast

[files]
../../rtl/dwk_pkg.sv
../../rtl/trk/dwk_trk_pkg.sv
../../rtl/trk/dwk_trk_queue.sv
../../rtl/trk/dwk_trk_lock.sv
../../rtl/trk/dwk_trk_path.sv
../../rtl/trk/dwk_trk_seq.sv
dwk_trk_cordic_abstract.sv
dwk_trk_div_abstract.sv
dwk_trk_mult_abstract.sv
dwk_trk_service_prove.sv

[file files.f]
dwk_pkg.sv
dwk_trk_pkg.sv
dwk_trk_queue.sv
dwk_trk_cordic_abstract.sv
dwk_trk_div_abstract.sv
dwk_trk_mult_abstract.sv
dwk_trk_lock.sv
dwk_trk_path.sv
dwk_trk_seq.sv
dwk_trk_service_prove.sv
