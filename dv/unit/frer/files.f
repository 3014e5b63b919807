rtl/common/gft_pkg.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_2p.sv
rtl/frer/gft_frer_pkg.sv
rtl/frer/gft_frer_update.sv
rtl/frer/gft_frer_records.sv
rtl/frer/gft_frer.sv
rtl/ct/gft_ct_frer.sv
dv/unit/frer/tb_frer.sv
