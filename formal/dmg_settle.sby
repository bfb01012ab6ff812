# =============================================================================
# dmg_settle.sby : settled bits and skips against the stopping rule at M = 8
# =============================================================================

[tasks]
w4_p8
r1_w4_p8

# At R = 1 the induction closes at depth 5. At R = 2 it did not close within
# 25 minutes at depth 5 or 8, so that task is bounded, 20 clocks from reset.
[options]
r1_w4_p8: mode prove
r1_w4_p8: depth 5
w4_p8: mode bmc
w4_p8: depth 20
timeout 1800

[engines]
smtbmc yices

[script]
w4_p8: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -I rtl rtl/dmg_pkg.sv rtl/dmg_settle.sv formal/dmg_settle_props.sv formal/dmg_formal_start.sv formal/dmg_settle_formal.sv --top dmg_settle_formal -G SET_W=4
r1_w4_p8: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -I rtl rtl/dmg_pkg.sv rtl/dmg_settle.sv formal/dmg_settle_props.sv formal/dmg_formal_start.sv formal/dmg_settle_formal.sv --top dmg_settle_formal -G SET_W=4
prep -top dmg_settle_formal
flatten
opt -full
opt_clean

[files]
rtl
formal
