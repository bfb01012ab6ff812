+incdir+dv/model
+incdir+rtl
dv/model/dmg_model_pkg.sv
