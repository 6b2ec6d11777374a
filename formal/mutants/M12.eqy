# ==============================================================================
# M12.eqy : window response source after reset, band correlators
# ==============================================================================

# One channel is enough, because the response registers do not depend on the
# channel count. The wrapper hides read data while no acknowledge is given,
# as the register unit does. Every register starts from its reset value. The
# acknowledge and the data source flag are left unmatched, so their partition
# carries the fact that the flag only differs while no acknowledge is given.
# The interface nets of the wrapper only copy ports, so they are left
# unmatched, and the unmasked read data with them. The channel instance
# becomes ports, so only the band logic is compared, in one partition.

[gold]
read_slang -f rtl/dwk.f formal/mutants/dwk_corr_flat.sv --top dwk_corr_flat -G NUM_CHANNELS=1 --blackboxed-module dwk_corr_chan
expose -evert t:dwk_corr_chan
prep -flatten -top dwk_corr_flat
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_corr_flat

[gate]
read_slang -f mutant/rtl.f formal/mutants/dwk_corr_flat.sv --top dwk_corr_flat -G NUM_CHANNELS=1 --blackboxed-module dwk_corr_chan
expose -evert t:dwk_corr_chan
prep -flatten -top dwk_corr_flat
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_corr_flat

[match *]
gold-nomatch u_corr.ack_from_port
gold-nomatch u_corr.regs_ack
gold-nomatch time_bus.*
gold-nomatch chan.*
gold-nomatch commit.*
gold-nomatch loops.*
gold-nomatch latch.*
gold-nomatch regs.*

[partition *]
merge *

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
xprop off
engine abc pdr

