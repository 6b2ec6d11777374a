+incdir+dv/tb
dv/tb/tb_regmap.sv
dv/tb/tb_regmap.c
