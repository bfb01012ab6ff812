+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_regfile.sv
dv/unit/dmg_regfile_tb.sv
