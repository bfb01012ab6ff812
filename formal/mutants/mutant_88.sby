# =============================================================================
# mutant_88.sby : delta write-back mutant 88 miter at M = 8, R = 2
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_delta_writeback$/module dmg_delta_writeback_mut/" -e "66s/total = (SUM_W + 1)'(post) + /total = (SUM_W - 1)'(post) + /" rtl/dmg_delta_writeback.sv > dmg_delta_writeback_mut.sv
!sed -n 66p dmg_delta_writeback_mut.sv | grep -qF "total = (SUM_W - 1)'(post) + (SUM_W + 1)'(first) + (SUM_W + 1)'(second);"
!test "$(diff rtl/dmg_delta_writeback.sv dmg_delta_writeback_mut.sv | grep -c '^[<>]')" = 4
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_delta_writeback.sv dmg_delta_writeback_mut.sv dmg_mutant_miter_88.sv --top dmg_mutant_miter_88
prep -top dmg_mutant_miter_88
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_delta_writeback.sv rtl/dmg_delta_writeback.sv
dmg_mutant_miter_88.sv formal/mutants/dmg_mutant_miter_88.sv
