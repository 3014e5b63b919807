rtl/common/gft_pkg.sv
rtl/mem/gft_sram_1p_tile.sv
rtl/mem/gft_sram_2p_tile.sv
rtl/mem/gft_ram_1p.sv
rtl/mem/gft_ram_2p.sv
rtl/regs/gft_irq_ctrl.sv
rtl/regs/gft_regs_gcl.sv
rtl/regs/gft_regs_port.sv
rtl/regs/gft_regs_table.sv
rtl/regs/gft_regs.sv
dv/unit/regs/tb_regs.sv
