+incdir+dv/unit
-f rtl/common/common.f
-f rtl/common/checkers.f
dv/unit/common/tb_common.sv
