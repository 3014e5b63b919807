[tasks]
prove
cover
same_cycle

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
cover: vcd_sim on
same_cycle: mode bmc
same_cycle: depth 28

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top gft_gate_engine_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_1p.sv gft_sram_1p_tile.sv gft_gcl_pkg.sv gft_seq_divider.sv gft_gcl_tracker.sv gft_gcl_scan.sv gft_gcl_guard.sv gft_gcl_step.sv gft_gate_engine.sv gft_gate_engine_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_gate_engine_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_1p.sv gft_sram_1p_tile.sv gft_gcl_pkg.sv gft_seq_divider.sv gft_gcl_tracker.sv gft_gcl_scan.sv gft_gcl_guard.sv gft_gcl_step.sv gft_gate_engine.sv gft_gate_engine_formal.sv
same_cycle: read_slang -D GFT_SAME_CYCLE -D SYNTHESIS -D FORMAL --top gft_gate_engine_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_1p.sv gft_sram_1p_tile.sv gft_gcl_pkg.sv gft_seq_divider.sv gft_gcl_tracker.sv gft_gcl_scan.sv gft_gcl_guard.sv gft_gcl_step.sv gft_gate_engine.sv gft_gate_engine_formal.sv
prep -top gft_gate_engine_formal
opt -full

[files]
rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/gate/gft_gcl_pkg.sv
rtl/gate/gft_seq_divider.sv
rtl/gate/gft_gcl_tracker.sv
rtl/gate/gft_gcl_scan.sv
rtl/gate/gft_gcl_guard.sv
rtl/gate/gft_gcl_step.sv
rtl/gate/gft_gate_engine.sv
dv/formal/gate_engine/gft_gate_engine_formal.sv
