rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_fifo.sv
rtl/common/gft_tbl_port.sv
rtl/mac/gft_crc32.sv
rtl/fwd/gft_hdr_arb.sv
rtl/fwd/gft_fdb.sv
rtl/fwd/gft_vlan_table.sv
rtl/fwd/gft_classifier.sv
rtl/ct/gft_ct_permit.sv
rtl/fwd/gft_fwd_pipe.sv
dv/unit/fwd_pipe/tb_fwd_pipe.sv
