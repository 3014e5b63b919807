rtl/common/gft_pkg.sv
rtl/regs/gft_irq_ctrl.sv
dv/unit/irq_ctrl/tb_irq_ctrl.sv
