# =============================================================================
# mutant_72.sby : sequencer mutant 72 miter at M = 8
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
# Mutant copy
!sed -e "s/^module dmg_sequencer$/module dmg_sequencer_mut/" -e "53s/if ((ISSUE_A >= P_MIN) || (CAPTURE_X >= P_MIN)) begin : g_cycle_check/if ((ISSUE_A >= P_MIN) \&\& (CAPTURE_X >= P_MIN)) begin : g_cycle_check/" rtl/dmg_sequencer.sv > dmg_sequencer_mut.sv
!sed -n 53p dmg_sequencer_mut.sv | grep -qF "if ((ISSUE_A >= P_MIN) && (CAPTURE_X >= P_MIN)) begin : g_cycle_check"
!test "$(diff rtl/dmg_sequencer.sv dmg_sequencer_mut.sv | grep -c '^[<>]')" = 4
read_slang -DDMG_M=8 -DSYNTHESIS -I rtl rtl/dmg_pkg.sv rtl/dmg_sequencer.sv dmg_sequencer_mut.sv dmg_mutant_miter_72.sv --top dmg_mutant_miter_72
prep -top dmg_mutant_miter_72
flatten
opt -full
opt_clean

[files]
rtl/dmg_pkg.sv rtl/dmg_pkg.sv
rtl/dmg_shipped_table.svh rtl/dmg_shipped_table.svh
rtl/dmg_sequencer.sv rtl/dmg_sequencer.sv
dmg_mutant_miter_72.sv formal/mutants/dmg_mutant_miter_72.sv
