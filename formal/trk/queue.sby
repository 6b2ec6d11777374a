# ==============================================================================
# queue.sby : loop request order and wait
# ==============================================================================
#
# prove   k-induction of depth 4 at three channels of two bands: requests
#         leave in arrival order and each waits behind every other slot at
#         most once
# small   the same at three channels of one band

[tasks]
prove
small

[options]
prove: mode prove
prove: depth 4
small: mode prove
small: depth 4

[engines]
prove: smtbmc yices
small: smtbmc yices

[script]
prove: read_slang dwk_pkg.sv dwk_trk_pkg.sv dwk_trk_queue.sv dwk_trk_queue_props.sv dwk_trk_queue_prove.sv --top dwk_trk_queue_prove -G NUM_BANDS=2 -G NUM_CHANNELS=3
small: read_slang dwk_pkg.sv dwk_trk_pkg.sv dwk_trk_queue.sv dwk_trk_queue_props.sv dwk_trk_queue_prove.sv --top dwk_trk_queue_prove -G NUM_BANDS=1 -G NUM_CHANNELS=3
prep -top dwk_trk_queue_prove

[files]
../../rtl/dwk_pkg.sv
../../rtl/trk/dwk_trk_pkg.sv
../../rtl/trk/dwk_trk_queue.sv
dwk_trk_queue_props.sv
dwk_trk_queue_prove.sv
