-f dv/model/model.f
+incdir+dv/tb
+define+DMG_TB_GATES
dv/tb/dmg_tb_if.sv
dv/tb/dmg_tb_pkg.sv
dv/tb/dmg_tb_stream_check.sv
dv/tb/dmg_tb_top.sv
dv/gls/dmg_gls_known_check.sv
dv/gls/dmg_gls_bind.sv
