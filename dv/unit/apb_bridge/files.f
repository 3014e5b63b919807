rtl/common/gft_pkg.sv
rtl/mem/gft_sync.sv
rtl/regs/gft_apb_bridge.sv
dv/unit/apb_bridge/tb_apb_bridge.sv
