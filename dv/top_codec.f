-f rtl/dmg_codec.f
-f dv/model/model.f
+define+DMG_VARIANT_A
+incdir+dv/tb
dv/tb/dmg_tb_if.sv
dv/tb/dmg_tb_pkg.sv
dv/tb/dmg_tb_stream_check.sv
dv/tb/dmg_tb_top.sv
dv/tb/dmg_tb_issue_probe.sv
dv/tb/dmg_tb_parity_probe.sv
