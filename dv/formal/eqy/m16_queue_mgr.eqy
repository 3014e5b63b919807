# Equivalence of the queue manager with mutant M16 applied to a copy.
# run.py fills in @ROOT@, @BUILD@ and @GATE@ and runs the job once per build.

[gold]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_queue_mgr --blackboxed-module gft_ram_2p @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/mem/gft_sram_2p_tile.sv @ROOT@/rtl/mem/gft_ram_2p.sv @ROOT@/rtl/buf/gft_buf_arb.sv @ROOT@/rtl/buf/gft_queue_mgr.sv
prep -top gft_queue_mgr

[gate]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_queue_mgr --blackboxed-module gft_ram_2p @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/mem/gft_sram_2p_tile.sv @ROOT@/rtl/mem/gft_ram_2p.sv @ROOT@/rtl/buf/gft_buf_arb.sv @GATE@
prep -top gft_queue_mgr

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
