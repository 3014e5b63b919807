# Equivalence of gft_gate_engine with mutant m48 applied to a copy.
# run.py fills in @ROOT@, @BUILD@ and @GATE@ and runs the job once per build.

[gold]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_gate_engine --blackboxed-module gft_ram_1p @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/gate/gft_gcl_pkg.sv @ROOT@/rtl/mem/gft_sram_1p_tile.sv @ROOT@/rtl/mem/gft_ram_1p.sv @ROOT@/rtl/gate/gft_seq_divider.sv @ROOT@/rtl/gate/gft_gcl_scan.sv @ROOT@/rtl/gate/gft_gcl_tracker.sv @ROOT@/rtl/gate/gft_gcl_guard.sv @ROOT@/rtl/gate/gft_gcl_step.sv @ROOT@/rtl/gate/gft_gate_engine.sv
prep -top gft_gate_engine

[gate]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_gate_engine --blackboxed-module gft_ram_1p @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/gate/gft_gcl_pkg.sv @ROOT@/rtl/mem/gft_sram_1p_tile.sv @ROOT@/rtl/mem/gft_ram_1p.sv @ROOT@/rtl/gate/gft_seq_divider.sv @ROOT@/rtl/gate/gft_gcl_scan.sv @ROOT@/rtl/gate/gft_gcl_tracker.sv @ROOT@/rtl/gate/gft_gcl_guard.sv @GATE@ @ROOT@/rtl/gate/gft_gate_engine.sv
prep -top gft_gate_engine

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
