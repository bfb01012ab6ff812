+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv
dv/unit/dmg_qsn_shifter_tb.sv
