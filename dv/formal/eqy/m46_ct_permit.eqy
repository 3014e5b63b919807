# Equivalence of gft_ct_permit with mutant m46 applied to a copy.
# run.py fills in @ROOT@, @BUILD@ and @GATE@ and runs the job once per build.

[gold]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_ct_permit @ROOT@/rtl/common/gft_pkg.sv @ROOT@/rtl/ct/gft_ct_permit.sv
prep -top gft_ct_permit

[gate]
plugin -i slang
read_slang -DGFT_BUILD=@BUILD@ --top gft_ct_permit @ROOT@/rtl/common/gft_pkg.sv @GATE@
prep -top gft_ct_permit

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
