rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mac/gft_crc32.sv
rtl/fwd/gft_classifier.sv
dv/unit/classifier/tb_classifier.sv
