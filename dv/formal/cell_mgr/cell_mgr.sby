[tasks]
prove
pdr
bmc
bmc_smt
cover

[options]
prove: mode prove
prove: depth 1
pdr: mode prove
bmc: mode bmc
bmc: depth 20
bmc_smt: mode bmc
bmc_smt: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: abc bmc3
bmc_smt: smtbmc yices
cover: smtbmc yices

[script]
pdr: read_slang -D GFT_ONE_ASSERT -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
prove: read_slang -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
bmc: read_slang -D GFT_PROPERTIES_ONLY -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
bmc_smt: read_slang -D GFT_PROPERTIES_ONLY -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
prep -top gft_cell_mgr_formal
memory_map
opt -full

[files]
rtl/common/gft_pkg.sv
dv/formal/common/gft_formal_pkg.sv
rtl/mem/gft_ram_2p.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_fifo.sv
rtl/buf/gft_buf_arb.sv
rtl/buf/gft_cell_mgr.sv
dv/formal/cell_mgr/gft_cell_mgr_formal.sv
