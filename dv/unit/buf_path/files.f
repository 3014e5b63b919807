rtl/common/gft_pkg.sv
rtl/frer/gft_frer_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/buf/gft_buf_arb.sv
rtl/buf/gft_pkt_mem.sv
rtl/buf/gft_cell_refs.sv
rtl/buf/gft_cell_mgr.sv
rtl/buf/gft_queue_mgr.sv
rtl/buf/gft_ing_order.sv
rtl/buf/gft_ing_writer.sv
rtl/buf/gft_egr_reader.sv
dv/unit/buf_path/tb_buf_path.sv
