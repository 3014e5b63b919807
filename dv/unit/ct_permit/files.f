rtl/common/gft_pkg.sv
rtl/ct/gft_ct_permit.sv
dv/unit/ct_permit/tb_ct_permit.sv
