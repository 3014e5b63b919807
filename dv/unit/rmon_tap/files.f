rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/regs/gft_rmon_tap.sv
dv/unit/rmon_tap/tb_rmon_tap.sv
