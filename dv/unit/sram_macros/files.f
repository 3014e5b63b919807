+define+GFT_SRAM_MACROS
dv/gls/gft_gls_sram_models.sv
rtl/mem/gft_sram_macro.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
dv/unit/sram_macros/tb_sram_macros.sv
