# ==============================================================================
# sram.sby : code SRAM arbiter, locked scrub pair and array writes
# ==============================================================================
#
# prove   k-induction of depth 6 with four generators and every request,
#         address and read word free: one grant at a time to a requester in
#         priority order, no grant in the three cycles after a scrub read, the
#         write-back in the fourth, no array write but the clear, a window
#         write or a write-back, and a window read held until its grant is
#         granted within GENERATORS + 3 cycles. The clear outlasts the base
#         case, so every state after it is reached through the induction.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang dwk_pkg.sv dwk_code_pkg.sv dwk_ram_1p_free.sv dwk_code_sram.sv dwk_code_sram_props.sv dwk_code_sram_prove.sv --top dwk_code_sram_prove
prep -top dwk_code_sram_prove

[files]
../../rtl/dwk_pkg.sv
../../rtl/code/dwk_code_pkg.sv
../../rtl/code/dwk_code_sram.sv
dwk_ram_1p_free.sv
dwk_code_sram_props.sv
dwk_code_sram_prove.sv
