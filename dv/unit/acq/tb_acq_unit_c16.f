-GNUM_CORRELATORS=16
-f dv/unit/acq/tb_acq_unit.f
