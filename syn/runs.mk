# ==============================================================================
# runs.mk : layout runs of the sign-off and their sizes
# ==============================================================================

# Each run lays out one unit from the same config and SDC. Datapaths keep
# their full widths, and only counts are reduced: the channels of the band,
# because two channels would pass 40,000 cells, and the correlators of the
# acquisition engine, whose 256 come to about 338,000 cells.
DWK_RUNS := fe tm regs trk band replica snapshot acq top

# Correlators of the reduced engine in the acq and top runs
DWK_CORRELATORS := 16

DWK_TOP_fe        := dwk_fe
DWK_PARAMETERS_fe := NUM_BANDS=2

DWK_TOP_tm        := dwk_tm
DWK_PARAMETERS_tm := NUM_BANDS=2 NUM_CHANNELS=12

DWK_TOP_regs        := dwk_regs
DWK_PARAMETERS_regs := NUM_BANDS=2 NUM_CHANNELS=12

DWK_TOP_trk        := dwk_trk
DWK_PARAMETERS_trk := NUM_BANDS=2 NUM_CHANNELS=12

# One band with its code SRAM, at one channel
DWK_TOP_band        := dwk_band
DWK_PARAMETERS_band := NUM_BANDS=2 BAND=0 NUM_CHANNELS=1

# The replica buffer and snapshot RAMs of the acquisition engine, in their
# wrappers, as the engine itself is in no run. The macros are 784 um wide,
# so these cores are sized by the macro and its halo, not by utilization.
DWK_TOP_replica         := dwk_ram_1p
DWK_PARAMETERS_replica  := WORDS=256 WIDTH=64
DWK_UTILIZATION_replica := 10

DWK_TOP_snapshot         := dwk_ram_1p
DWK_PARAMETERS_snapshot  := WORDS=2048 WIDTH=64
DWK_UTILIZATION_snapshot := 35

# The acquisition engine with its snapshot RAM and replica buffer
DWK_TOP_acq        := dwk_acq
DWK_PARAMETERS_acq := NUM_BANDS=2 NUM_CORRELATORS=$(DWK_CORRELATORS)

# Reduced top level, also the netlist of the gate-level runs
DWK_TOP_top        := dwk_top
DWK_PARAMETERS_top := NUM_BANDS=1 NUM_CHANNELS=1 NUM_CORRELATORS=$(DWK_CORRELATORS)
