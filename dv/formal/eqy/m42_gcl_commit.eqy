# Equivalence of gft_gcl_commit with mutant m42 applied to a copy.
# run.py fills in @ROOT@, @BUILD@ and @GATE@ and runs the job once per build.

[gold]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_gcl_commit @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/gate/gft_gcl_pkg.sv @ROOT@/rtl/gate/gft_seq_divider.sv @ROOT@/rtl/gate/gft_gcl_commit.sv
prep -top gft_gcl_commit

[gate]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_gcl_commit @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/gate/gft_gcl_pkg.sv @ROOT@/rtl/gate/gft_seq_divider.sv @GATE@
prep -top gft_gcl_commit

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
