rtl/common/gft_pkg.sv
rtl/gate/gft_seq_divider.sv
rtl/time/gft_timebase.sv
rtl/time/gft_time_reg.sv
rtl/time/gft_step_reg.sv
dv/unit/timebase/tb_timebase.sv
