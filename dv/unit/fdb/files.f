rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_fifo.sv
rtl/mac/gft_crc32.sv
rtl/fwd/gft_fdb.sv
dv/unit/fdb/tb_fdb.sv
