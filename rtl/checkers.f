-f rtl/common/checkers.f
-f rtl/fe/fe_chk.f
-f rtl/nco/nco_chk.f
-f rtl/code/code_chk.f
-f rtl/corr/corr_chk.f
-f rtl/trk/trk_chk.f
-f rtl/acq/acq_chk.f
-f rtl/tm/tm_chk.f
-f rtl/regs/regs_chk.f
