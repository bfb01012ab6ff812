+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_slotter.sv
rtl/dmg_code_table.sv
rtl/dmg_sequencer.sv
rtl/dmg_settle.sv
dv/unit/dmg_control_tb.sv
