# ==============================================================================
# M05.eqy : slew direction value at start, channel NCO
# ==============================================================================

# The channel NCO has no parameters. Every register starts from its reset
# value. The slew direction, the remainder, the step and the halves of the
# code sum are left unmatched. Their partitions then carry the two facts that
# make the fault harmless: the remainder and the step stay zero until the
# first start or slot take, and a retarding zero step adds its complement
# plus one, which gives the same sum and carry.

[gold]
read_slang rtl/dwk_pkg.sv rtl/nco/dwk_nco_chan.sv --top dwk_nco_chan
prep -top dwk_nco_chan
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_chan

[gate]
read_slang rtl/dwk_pkg.sv mutant/rtl/nco/dwk_nco_chan.sv --top dwk_nco_chan
prep -top dwk_nco_chan
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_chan

[match *]
gold-nomatch slew_down
gold-nomatch slew_left
gold-nomatch slew_left_next
gold-nomatch left_zero
gold-nomatch slot_take
gold-nomatch slot_ready
gold-nomatch boundary_down
gold-nomatch step_hold
gold-nomatch step_slot
gold-nomatch step_carried
gold-nomatch step_boundary
gold-nomatch held_step
gold-nomatch boundary_step
gold-nomatch step_choice
gold-nomatch down_copy
gold-nomatch down_choice
gold-nomatch boundary_taken
gold-nomatch step
gold-nomatch left_low
gold-nomatch left_mid
gold-nomatch left_high_less
gold-nomatch left_low_borrow
gold-nomatch left_mid_borrow
gold-nomatch choice_left_low
gold-nomatch choice_left_mid
gold-nomatch choice_code_low
gold-nomatch choice_code_high
gold-nomatch g_choice*
gold-nomatch code_low
gold-nomatch code_high
gold-nomatch advance_down
gold-nomatch code_carry

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
xprop off
engine abc pdr
