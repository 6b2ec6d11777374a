+incdir+rtl/common
rtl/trk/dwk_trk_chk.sv
rtl/trk/dwk_trk_queue_chk.sv
rtl/trk/dwk_trk_seq_chk.sv
rtl/trk/dwk_trk_path_chk.sv
rtl/trk/dwk_trk_binds.sv
