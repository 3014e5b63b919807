[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 24
cover: vcd_sim on

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
prep -top gft_frer_formal
opt -full

[files]
rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
dv/formal/frer/gft_frer_formal.sv
frer rtl/frer
mem rtl/mem
