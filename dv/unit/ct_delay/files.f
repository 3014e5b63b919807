rtl/common/gft_pkg.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_2p.sv
rtl/ct/gft_ct_delay.sv
dv/unit/ct_delay/tb_ct_delay.sv
