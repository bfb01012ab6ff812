# =============================================================================
# mutant_69.sby : encoder mutant 69, the widened update is a no-op, M = 8
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv rtl/dmg_qsn_shifter.sv rtl/dmg_enc_input.sv rtl/dmg_encoder.sv dmg_mutant_check_69.sv --top dmg_mutant_check_69
prep -top dmg_mutant_check_69
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_qsn_network.sv rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv rtl/dmg_qsn_shifter.sv
rtl/dmg_enc_input.sv rtl/dmg_enc_input.sv
rtl/dmg_encoder.sv rtl/dmg_encoder.sv
dmg_mutant_check_69.sv formal/mutants/dmg_mutant_check_69.sv
