rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/buf/gft_buf_arb.sv
rtl/buf/gft_cell_refs.sv
rtl/buf/gft_cell_mgr.sv
dv/unit/cell_mgr/tb_cell_mgr.sv
