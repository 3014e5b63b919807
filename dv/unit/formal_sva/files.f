rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_fifo.sv
rtl/buf/gft_buf_arb.sv
rtl/buf/gft_cell_refs.sv
rtl/buf/gft_cell_mgr.sv
rtl/gate/gft_gcl_pkg.sv
rtl/frer/gft_frer_pkg.sv
rtl/frer/gft_frer_update.sv
rtl/frer/gft_frer_records.sv
rtl/frer/gft_frer.sv
rtl/gate/gft_seq_divider.sv
rtl/gate/gft_gcl_tracker.sv
rtl/gate/gft_gcl_scan.sv
rtl/gate/gft_gcl_guard.sv
rtl/gate/gft_gcl_step.sv
rtl/gate/gft_gate_engine.sv
dv/formal/cell_mgr/gft_cell_mgr_formal.sv
dv/formal/cell_mgr/gft_cell_mgr_sva.sv
dv/formal/gate_engine/gft_gate_engine_formal.sv
dv/formal/gate_engine/gft_gate_engine_sva.sv
dv/formal/frer/gft_frer_formal.sv
dv/formal/frer/gft_frer_sva.sv
dv/unit/formal_sva/tb_formal_sva.sv
