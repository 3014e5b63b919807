rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/buf/gft_egr_reader.sv
rtl/tx/gft_egr_share.sv
dv/unit/egr_share/tb_egr_share.sv
