# ==============================================================================
# M04.eqy : spare scan slot start flag, band NCO
# ==============================================================================

# Three channels in four slots leave one spare slot, the smallest case of
# the padding. Every register starts from its reset value. The scan counter
# is left unmatched, so its partition keeps the wrap at the last channel and
# the spare slot is seen to be never read. The interface nets of the wrapper
# only copy ports, so they are left unmatched to save partitions. The
# channel and aiding instances become ports, so only the band logic is
# compared, in one partition. Registers that load data in the reset cycle
# start from zero in both designs.

[gold]
read_slang -f rtl/dwk.f formal/mutants/dwk_nco_flat.sv --top dwk_nco_flat -G NUM_CHANNELS=3 --blackboxed-module dwk_nco_chan --blackboxed-module dwk_nco_aid
expose -evert t:dwk_nco_chan t:dwk_nco_aid
prep -flatten -top dwk_nco_flat
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_flat
setundef -zero -init

[gate]
read_slang -f mutant/rtl.f formal/mutants/dwk_nco_flat.sv --top dwk_nco_flat -G NUM_CHANNELS=3 --blackboxed-module dwk_nco_chan --blackboxed-module dwk_nco_aid
expose -evert t:dwk_nco_chan t:dwk_nco_aid
prep -flatten -top dwk_nco_flat
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w dwk_nco_flat
setundef -zero -init

[match *]
gold-nomatch u_nco.scan_channel
gold-nomatch u_nco.slot_start
gold-nomatch chan.*
gold-nomatch loops.*
gold-nomatch time_bus.*

[partition *]
merge *

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
xprop off
engine abc pdr
