# ==============================================================================
# service.sby : loop requests served within one integration
# ==============================================================================
#
# order    PDR, unbounded: at most every other channel is popped ahead of a
#          waiting request, each pop takes a queued channel with its own flags
# stay     PDR, unbounded: every step of a service ends within its own limit,
#          916 cycles over the longest service
#
# Each runs the queue and the service sequence, of three channels for order
# and two for stay, with the datapath reduced to its busy timing.

[tasks]
order
stay

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
stay: read_slang dwk_pkg.sv dwk_trk_pkg.sv dwk_trk_queue.sv dwk_trk_path_abstract.sv dwk_trk_seq.sv dwk_trk_service_prove.sv --top dwk_trk_service_prove -G NUM_BANDS=1 -G NUM_CHANNELS=2 -G STAY_TASK=1
order: read_slang dwk_pkg.sv dwk_trk_pkg.sv dwk_trk_queue.sv dwk_trk_path_abstract.sv dwk_trk_seq.sv dwk_trk_service_prove.sv --top dwk_trk_service_prove -G NUM_BANDS=1 -G NUM_CHANNELS=3
hierarchy -top dwk_trk_service_prove
setundef -undriven -anyseq
prep -top dwk_trk_service_prove

[files]
../../rtl/dwk_pkg.sv
../../rtl/trk/dwk_trk_pkg.sv
../../rtl/trk/dwk_trk_queue.sv
../../rtl/trk/dwk_trk_seq.sv
dwk_trk_path_abstract.sv
dwk_trk_service_prove.sv
