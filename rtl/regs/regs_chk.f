+incdir+rtl/common
rtl/regs/dwk_regs_chk.sv
rtl/regs/dwk_regs_stage_chk.sv
rtl/regs/dwk_regs_binds.sv
