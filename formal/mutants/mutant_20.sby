# =============================================================================
# mutant_20.sby : check unit mutant 20 miter at M = 8
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_check_unit$/module dmg_check_unit_mut/" -e "259s/state_new      = '0;/state_new      = '1;/" rtl/dmg_check_unit.sv > dmg_check_unit_mut.sv
!sed -n 259p dmg_check_unit_mut.sv | grep -qF "state_new      = '1;"
!test "$(diff rtl/dmg_check_unit.sv dmg_check_unit_mut.sv | grep -c '^[<>]')" = 4
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_check_unit.sv dmg_check_unit_mut.sv dmg_mutant_miter_20.sv --top dmg_mutant_miter_20
prep -top dmg_mutant_miter_20
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_check_unit.sv rtl/dmg_check_unit.sv
dmg_mutant_miter_20.sv formal/mutants/dmg_mutant_miter_20.sv
