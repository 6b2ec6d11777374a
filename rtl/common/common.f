rtl/common/dwk_ram_1p.sv
rtl/common/dwk_ram_2p.sv
rtl/common/dwk_sync.sv
rtl/common/dwk_reset_tree.sv
rtl/common/dwk_fifo.sv
-f rtl/common/macros/macros.f
