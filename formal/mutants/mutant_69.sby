# =============================================================================
# mutant_69.sby : encoder mutant 69 miter at M = 8
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_encoder$/module dmg_encoder_mut/" -e "273s/if (active_q \&\& first_q) begin/if (active_q || first_q) begin/" rtl/dmg_encoder.sv > dmg_encoder_mut.sv
!sed -n 273p dmg_encoder_mut.sv | grep -qF "if (active_q || first_q) begin"
!test "$(diff rtl/dmg_encoder.sv dmg_encoder_mut.sv | grep -c '^[<>]')" = 4
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv rtl/dmg_qsn_shifter.sv rtl/dmg_enc_input.sv rtl/dmg_encoder.sv dmg_encoder_mut.sv dmg_mutant_miter_69.sv --top dmg_mutant_miter_69
prep -top dmg_mutant_miter_69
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
dmg_mutant_miter_69.sv formal/mutants/dmg_mutant_miter_69.sv
