+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_reg_pkg.sv
rtl/dmg_reg_events.sv
rtl/dmg_regfile.sv
dv/unit/dmg_regfile_tb.sv
