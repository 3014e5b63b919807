rtl/common/gft_pkg.sv
rtl/mms/gft_mms_rx.sv
dv/unit/mms_rx/tb_mms_rx.sv
