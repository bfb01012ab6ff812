# =============================================================================
# dmg_settle.sby : settled bits and skips against the stopping rule at M = 8
# =============================================================================

[tasks]
w4_p8
r1_w4_p8

[options]
mode prove
depth 3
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
