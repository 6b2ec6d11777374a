rtl/acq/dwk_acq_pkg.sv
rtl/acq/dwk_acq_queue.sv
rtl/acq/dwk_acq_capture.sv
rtl/acq/dwk_acq_fill.sv
rtl/acq/dwk_acq_feed.sv
rtl/acq/dwk_acq_seq.sv
rtl/acq/dwk_acq_corr.sv
rtl/acq/dwk_acq_array.sv
rtl/acq/dwk_acq_power.sv
rtl/acq/dwk_acq_peak.sv
rtl/acq/dwk_acq.sv
