# ==============================================================================
# M05.eqy : reset direction of the slew step, channel NCO
# ==============================================================================

# The channel NCO is compared alone. Every register starts from its reset
# value. No internal net is matched, because the direction, the registered
# code sums and the carry correction all differ until the first start or
# slot take, and only their joint effect on the ports is equal. Every net
# but the ports is renamed out of the match, so the one partition is the whole
# channel, and PDR finds the invariant that ties the two directions to a zero
# step.

[gold]
read_slang -f rtl/dwk.f --top dwk_nco_chan
prep -flatten -top dwk_nco_chan
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_chan
setundef -zero -init
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -f mutant/rtl.f --top dwk_nco_chan
prep -flatten -top dwk_nco_chan
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_chan
setundef -zero -init
rename -hide w:* i:* o:* %u %d

[partition *]
merge *

[strategy sby]
use sby
xprop off
engine abc pdr
