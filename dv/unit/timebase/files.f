rtl/common/gft_pkg.sv
rtl/gate/gft_seq_divider.sv
rtl/time/gft_timebase.sv
dv/unit/timebase/tb_timebase.sv
