rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/gate/gft_gcl_pkg.sv
rtl/gate/gft_seq_divider.sv
rtl/gate/gft_gcl_tracker.sv
rtl/gate/gft_gcl_scan.sv
rtl/gate/gft_gcl_guard.sv
rtl/gate/gft_gcl_step.sv
rtl/gate/gft_gate_engine.sv
rtl/gate/gft_gcl_commit.sv
dv/unit/gate_engine/tb_gate_engine.sv
