-f dv/model/model.f
dv/xcheck/dmg_xcheck.sv
