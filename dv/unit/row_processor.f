+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv
rtl/dmg_check_unit.sv
rtl/dmg_row_processor.sv
dv/unit/dmg_row_processor_tb.sv
