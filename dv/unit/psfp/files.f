rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_2p.sv
rtl/common/gft_tbl_port.sv
rtl/psfp/gft_psfp_meter.sv
rtl/psfp/gft_psfp.sv
dv/unit/psfp/tb_psfp.sv
