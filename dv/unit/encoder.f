+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv
rtl/dmg_code_table.sv
rtl/dmg_enc_input.sv
rtl/dmg_encoder.sv
dv/unit/dmg_encoder_tb.sv
