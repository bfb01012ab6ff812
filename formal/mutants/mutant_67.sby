# =============================================================================
# mutant_67.sby : QSN network mutant 67 miter at M = 8
# =============================================================================

[tasks]
amounts
free

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_qsn_network #($/module dmg_qsn_network_mut #(/" -e "56s/assign lower_result\[r\] = down\[COPY\]\[s\] ? '0 : lower_source\[r\];/assign lower_result[r] = down[COPY][s] ? '1 : lower_source[r];/" rtl/dmg_qsn_network.sv > dmg_qsn_network_mut.sv
!sed -n 56p dmg_qsn_network_mut.sv | grep -qF "assign lower_result[r] = down[COPY][s] ? '1 : lower_source[r];"
!test "$(diff rtl/dmg_qsn_network.sv dmg_qsn_network_mut.sv | grep -c '^[<>]')" = 4
amounts: read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv dmg_qsn_network_mut.sv dmg_mutant_miter_67.sv --top dmg_mutant_miter_67
free: read_slang -DDMG_M=8 -DSYNTHESIS -DMITER_FREE_AMOUNTS -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv dmg_qsn_network_mut.sv dmg_mutant_miter_67.sv --top dmg_mutant_miter_67
prep -top dmg_mutant_miter_67
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_qsn_network.sv rtl/dmg_qsn_network.sv
dmg_mutant_miter_67.sv formal/mutants/dmg_mutant_miter_67.sv
