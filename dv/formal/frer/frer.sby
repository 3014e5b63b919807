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
bmc: read_slang -D SYNTHESIS -D FORMAL --top gft_frer_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_frer_pkg.sv gft_frer_update.sv gft_frer_records.sv gft_frer.sv gft_frer_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_frer_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_frer_pkg.sv gft_frer_update.sv gft_frer_records.sv gft_frer.sv gft_frer_formal.sv
prep -top gft_frer_formal
opt -full

[files]
rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/frer/gft_frer_pkg.sv
rtl/frer/gft_frer_update.sv
rtl/frer/gft_frer_records.sv
rtl/frer/gft_frer.sv
dv/formal/frer/gft_frer_formal.sv
