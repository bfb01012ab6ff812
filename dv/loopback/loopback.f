-f rtl/dmg_codec.f
rtl/dmg_rx_top.sv
-f dv/model/model.f
+incdir+dv/tb
+incdir+dv/loopback
dv/tb/dmg_tb_if.sv
dv/tb/dmg_tb_pkg.sv
dv/tb/dmg_tb_stream_check.sv
dv/loopback/dmg_lb_pkg.sv
dv/loopback/dmg_lb_top.sv
dv/tb/dmg_tb_parity_probe.sv
