rtl/common/gft_pkg.sv
rtl/mem/gft_sram_macro_stubs.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/mem/gft_sync.sv
rtl/mac/gft_crc32.sv
