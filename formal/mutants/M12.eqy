# ==============================================================================
# M12.eqy : window response source after reset, band correlators
# ==============================================================================

# One channel is enough, because the response registers do not depend on the
# channel count. The wrapper hides read data while no acknowledge is given,
# as the register unit does. Every register starts from its reset value. The
# acknowledge and the data source flag are left unmatched, so their partition
# carries the fact that the flag only differs while no acknowledge is given.
# The interface nets of the wrapper only copy ports, so they are left
# unmatched, and the unmasked read data with them.

[gold]
read_slang rtl/dwk_pkg.sv rtl/if/dwk_time_if.sv rtl/if/dwk_chan_if.sv rtl/if/dwk_commit_if.sv rtl/if/dwk_loop_if.sv rtl/if/dwk_latch_if.sv rtl/if/dwk_bus_if.sv rtl/corr/dwk_corr_wipe.sv rtl/corr/dwk_corr_cos.sv rtl/corr/dwk_corr_carrier.sv rtl/corr/dwk_corr_acc.sv rtl/corr/dwk_corr_chan.sv rtl/corr/dwk_corr.sv formal/mutants/dwk_corr_flat.sv --top dwk_corr_flat -G NUM_CHANNELS=1
prep -flatten -top dwk_corr_flat
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_corr_flat

[gate]
read_slang rtl/dwk_pkg.sv rtl/if/dwk_time_if.sv rtl/if/dwk_chan_if.sv rtl/if/dwk_commit_if.sv rtl/if/dwk_loop_if.sv rtl/if/dwk_latch_if.sv rtl/if/dwk_bus_if.sv rtl/corr/dwk_corr_wipe.sv rtl/corr/dwk_corr_cos.sv rtl/corr/dwk_corr_carrier.sv rtl/corr/dwk_corr_acc.sv rtl/corr/dwk_corr_chan.sv mutant/rtl/corr/dwk_corr.sv formal/mutants/dwk_corr_flat.sv --top dwk_corr_flat -G NUM_CHANNELS=1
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

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
xprop off
engine abc pdr
