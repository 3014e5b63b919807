rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/regs/gft_rmon.sv
dv/unit/rmon/tb_rmon.sv
