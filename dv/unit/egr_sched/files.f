rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/mac/gft_crc32.sv
rtl/tx/gft_tx_fcs.sv
rtl/tx/gft_frame_editor.sv
rtl/tx/gft_mac_tx.sv
rtl/tx/gft_egr_shaper.sv
rtl/tx/gft_egr_proj.sv
rtl/tx/gft_egr_sched.sv
dv/unit/egr_sched/tb_egr_sched.sv
