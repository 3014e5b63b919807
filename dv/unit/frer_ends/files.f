rtl/common/gft_pkg.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/frer/gft_frer_pkg.sv
rtl/frer/gft_frer_update.sv
rtl/frer/gft_frer_records.sv
rtl/frer/gft_frer.sv
rtl/buf/gft_ing_order.sv
rtl/buf/gft_ing_writer.sv
dv/unit/frer_ends/tb_frer_ends.sv
