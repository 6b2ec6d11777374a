# ==============================================================================
# M08.eqy : BOC(6,1) sign sum, channel code unit
# ==============================================================================

# The fault sets a bit of the sum above the one kept, so the cones of the
# matched registers and ports are compared as they stand. The window and tap
# instances become ports, so only the channel unit's own logic is compared,
# and every cone goes into one partition.

[gold]
read_slang -f rtl/dwk.f --top dwk_code_chan --blackboxed-module dwk_code_window --blackboxed-module dwk_code_tap
expose -evert t:dwk_code_window t:dwk_code_tap
prep -flatten -top dwk_code_chan
memory_map

[gate]
read_slang -f mutant/rtl.f --top dwk_code_chan --blackboxed-module dwk_code_window --blackboxed-module dwk_code_tap
expose -evert t:dwk_code_window t:dwk_code_tap
prep -flatten -top dwk_code_chan
memory_map

[partition *]
merge *

[strategy sat]
use sat
depth 1
