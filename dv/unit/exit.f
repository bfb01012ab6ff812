+incdir+rtl
rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv rtl/dmg_qsn_shifter.sv
rtl/dmg_exit_syndrome.sv
rtl/dmg_exit.sv
dv/unit/dmg_exit_tb.sv
