rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/tx/gft_frame_editor.sv
dv/unit/frame_editor/tb_frame_editor.sv
