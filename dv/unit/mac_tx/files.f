rtl/common/gft_pkg.sv
rtl/mac/gft_crc32.sv
rtl/tx/gft_tx_fcs.sv
rtl/tx/gft_mms_frag.sv
rtl/tx/gft_mms_tx.sv
rtl/tx/gft_mac_tx.sv
dv/unit/mac_tx/tb_mac_tx.sv
