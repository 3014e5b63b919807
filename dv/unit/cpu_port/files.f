rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/cpu/gft_cpu_port.sv
dv/unit/cpu_port/tb_cpu_port.sv
