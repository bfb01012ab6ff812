# =============================================================================
# mutant_57.sby : exit unit mutant 57 miter at M = 8
# =============================================================================

[tasks]
variant_b
variant_a

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_exit$/module dmg_exit_mut/" -e "200s/send_end_beat_q   <= '0;/send_end_beat_q   <= '1;/" rtl/dmg_exit.sv > dmg_exit_mut.sv
!sed -n 200p dmg_exit_mut.sv | grep -qF "send_end_beat_q   <= '1;"
!test "$(diff rtl/dmg_exit.sv dmg_exit_mut.sv | grep -c '^[<>]')" = 4
variant_b: read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv rtl/dmg_qsn_shifter.sv rtl/dmg_exit_syndrome.sv rtl/dmg_exit.sv dmg_exit_mut.sv dmg_mutant_miter_57.sv --top dmg_mutant_miter_57
variant_a: read_slang -DDMG_M=8 -DSYNTHESIS -DMITER_VARIANT_A -I rtl rtl/dmg_pkg.sv rtl/dmg_qsn_network.sv rtl/dmg_qsn_shifter.sv rtl/dmg_exit_syndrome.sv rtl/dmg_exit.sv dmg_exit_mut.sv dmg_mutant_miter_57.sv --top dmg_mutant_miter_57
prep -top dmg_mutant_miter_57
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_qsn_network.sv rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv rtl/dmg_qsn_shifter.sv
rtl/dmg_exit_syndrome.sv rtl/dmg_exit_syndrome.sv
rtl/dmg_exit.sv rtl/dmg_exit.sv
dmg_mutant_miter_57.sv formal/mutants/dmg_mutant_miter_57.sv
