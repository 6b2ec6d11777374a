rtl/trk/dwk_trk_pkg.sv
rtl/trk/dwk_trk_queue.sv
rtl/trk/dwk_trk_cordic.sv
rtl/trk/dwk_trk_div.sv
rtl/trk/dwk_trk_mult.sv
rtl/trk/dwk_trk_lock.sv
rtl/trk/dwk_trk_path.sv
rtl/trk/dwk_trk_seq.sv
rtl/trk/dwk_trk.sv
