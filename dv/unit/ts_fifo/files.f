rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/time/gft_ts_fifo.sv
dv/unit/ts_fifo/tb_ts_fifo.sv
