# ==============================================================================
# M47.eqy : top chunk of the aiding product, carry form
# ==============================================================================

# The chunks cover the product exactly, so the top chunk is CHUNK_W bits wide
# and its sum, taken in either form, is the same CHUNK_W-bit add. The aiding
# multiplier alone is compared, with every register matched by name.

[gold]
read_slang -f rtl/dwk.f --top dwk_nco_aid
prep -flatten -top dwk_nco_aid
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_aid
setundef -zero -init

[gate]
read_slang -f mutant/rtl.f --top dwk_nco_aid
prep -flatten -top dwk_nco_aid
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_aid
setundef -zero -init

[strategy sby]
use sby
xprop off
engine abc pdr
