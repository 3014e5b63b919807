[tasks]
bmc
cover
cut_bmc
cut_cover

[options]
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 24
cover: vcd_sim on
cut_bmc: mode bmc
cut_bmc: depth 16
cut_cover: mode cover
cut_cover: depth 24
cut_cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
cut_bmc: read_slang -G CutCommits=1 -G NumPaths=2 -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
cut_cover: read_slang -G CutCommits=1 -G NumPaths=2 -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_frer_formal -y frer -y mem --libext .sv gft_pkg.sv gft_formal_pkg.sv frer/gft_frer_pkg.sv gft_frer_formal.sv
prep -top gft_frer_formal
opt -full

[files]
rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
dv/formal/frer/gft_frer_formal.sv
frer rtl/frer
mem rtl/mem
