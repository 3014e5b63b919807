rtl/common/gft_pkg.sv
rtl/mac/gft_crc32.sv
rtl/mac/gft_mac_rx.sv
dv/unit/mac_rx/tb_mac_rx.sv
