+incdir+dv/lib
+incdir+dv/model
dv/model/tb_bz_model_dpi.sv
