# =============================================================================
# mutant_6.sby : slotter mutant 6 miter at M = 8
# =============================================================================

[tasks]
full
valid_tag

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_slotter$/module dmg_slotter_mut/" -e "227s/slot_first_q <= 1'b0;/slot_first_q <= 1'b1;/" rtl/dmg_slotter.sv > dmg_slotter_mut.sv
!sed -n 227p dmg_slotter_mut.sv | grep -qF "slot_first_q <= 1'b1;"
!test "$(diff rtl/dmg_slotter.sv dmg_slotter_mut.sv | grep -c '^[<>]')" = 4
full: read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_slotter.sv dmg_slotter_mut.sv dmg_mutant_miter_slotter.sv --top dmg_mutant_miter_slotter
valid_tag: read_slang -DDMG_M=8 -DSYNTHESIS -DMITER_VALID_TAG -I rtl rtl/dmg_pkg.sv rtl/dmg_slotter.sv dmg_slotter_mut.sv dmg_mutant_miter_slotter.sv --top dmg_mutant_miter_slotter
prep -top dmg_mutant_miter_slotter
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_slotter.sv rtl/dmg_slotter.sv
dmg_mutant_miter_slotter.sv formal/mutants/dmg_mutant_miter_slotter.sv
