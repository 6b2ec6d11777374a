-GNUM_BANDS=1
-f dv/unit/acq/tb_acq_unit.f
