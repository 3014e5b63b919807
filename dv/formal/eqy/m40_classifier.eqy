# Equivalence of gft_classifier with mutant m40 applied to a copy.
# run.py fills in @ROOT@, @BUILD@ and @GATE@ and runs the job once per build.

[gold]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_classifier --blackboxed-module gft_ram_1p --blackboxed-module gft_crc32 @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/mem/gft_sram_1p_tile.sv @ROOT@/rtl/mem/gft_ram_1p.sv @ROOT@/rtl/mac/gft_crc32.sv @ROOT@/rtl/fwd/gft_classifier.sv
prep -top gft_classifier

[gate]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_classifier --blackboxed-module gft_ram_1p --blackboxed-module gft_crc32 @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/mem/gft_sram_1p_tile.sv @ROOT@/rtl/mem/gft_ram_1p.sv @ROOT@/rtl/mac/gft_crc32.sv @GATE@
prep -top gft_classifier

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
