# =============================================================================
# mutant_47.sby : encoder input mutant 47 miter at M = 8
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_enc_input$/module dmg_enc_input_mut/" -e "150s/due_pos_q <= CFG_RESET.l - L_W'(CFG_RESET.j);/due_pos_q <= CFG_RESET.l + L_W'(CFG_RESET.j);/" rtl/dmg_enc_input.sv > dmg_enc_input_mut.sv
!sed -n 150p dmg_enc_input_mut.sv | grep -qF "due_pos_q <= CFG_RESET.l + L_W'(CFG_RESET.j);"
!test "$(diff rtl/dmg_enc_input.sv dmg_enc_input_mut.sv | grep -c '^[<>]')" = 4
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_enc_input.sv dmg_enc_input_mut.sv dmg_mutant_miter_47.sv --top dmg_mutant_miter_47
prep -top dmg_mutant_miter_47
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_enc_input.sv rtl/dmg_enc_input.sv
dmg_mutant_miter_47.sv formal/mutants/dmg_mutant_miter_47.sv
