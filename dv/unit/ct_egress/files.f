rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/ct/gft_ct_egress.sv
dv/unit/ct_egress/tb_ct_egress.sv
