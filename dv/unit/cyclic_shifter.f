+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_cyclic_shifter.sv
dv/unit/dmg_cyclic_shifter_tb.sv
