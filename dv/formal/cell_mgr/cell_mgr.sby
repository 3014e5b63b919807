[tasks]
bmc
cover
pdr
induction
step
step_props
prove_small
cover_small

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24
pdr: mode prove
induction: mode prove
induction: depth 1
step: mode bmc
step: depth 2
step_props: mode bmc
step_props: depth 2
prove_small: mode bmc
prove_small: depth 2
cover_small: mode cover
cover_small: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices
pdr: abc pdr
induction: smtbmc yices
step: abc bmc3
step_props: abc bmc3
prove_small: abc bmc3
cover_small: smtbmc yices

[script]
bmc: read_slang -D GFT_PROPERTIES_ONLY -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
cover: read_slang -D GFT_COVER -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
induction: read_slang -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
step: read_slang -D GFT_STEP -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
step_props: read_slang -D GFT_STEP -D GFT_STEP_CHECK=4159 -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
pdr: read_slang -D GFT_ONE_ASSERT -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
prove_small: read_slang -D GFT_STEP -D GFT_FORMAL_CELLS=8 -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
cover_small: read_slang -D GFT_COVER -D GFT_FORMAL_CELLS=8 -D SYNTHESIS -D FORMAL --top gft_cell_mgr_formal gft_pkg.sv gft_formal_pkg.sv gft_ram_2p.sv gft_sram_2p_tile.sv gft_fifo.sv gft_buf_arb.sv gft_cell_refs.sv gft_cell_mgr.sv gft_cell_mgr_formal.sv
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
rtl/buf/gft_cell_refs.sv
rtl/buf/gft_cell_mgr.sv
dv/formal/cell_mgr/gft_cell_mgr_formal.sv
