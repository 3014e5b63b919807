-f rtl/gft.f
+incdir+dv/top
dv/top/tb_top.sv
dv/model/gft_model.c
dv/model/gft_mms.c
dv/model/gft_model_stats.c
dv/model/gft_model_stimulus.c
