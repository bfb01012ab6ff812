# =============================================================================
# dmg_writeback.sby : exactly-once delta write-back at M = 8
# =============================================================================

[tasks]
w4_i3
w5_i3
w8_i2
w4_i3_j3
w8_i2_jx
z2_w4_i3
z4_w8_i2
z6_w5_i3_jx
p8_z4_w4_i1
p8_z2_w4_i1_j3
w16_i2
w9_i3
w12_i2_jx
p8_z4_w16_i1
r1_w4_i3
r1_w5_i3
r1_w8_i2
r1_w4_i3_j3
r1_w8_i2_jx
r1_z2_w4_i3
r1_z4_w8_i2
r1_z6_w5_i3_jx
r1_p8_z4_w4_i1
r1_p8_z2_w4_i1_j3

[options]
mode prove
timeout 1800
depth 8

# Bitwuzla closes the induction step of the R = 2 tasks in about a third of
# the time that Yices takes, and the R = 1 tasks in the same time
[engines]
smtbmc bitwuzla

[script]
w4_i3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3
w5_i3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=5 -G SET_I=3 -G SET_T=3
w8_i2: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3
w4_i3_j3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3 -G SET_J=3
w8_i2_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3 -G SWITCH_J=1 -G SWITCH_PM=1
z2_w4_i3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3 -G SET_Z=2
z4_w8_i2: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3 -G SET_Z=4
z6_w5_i3_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=5 -G SET_I=3 -G SET_T=3 -G SET_Z=6 -G SWITCH_J=1 -G SWITCH_PM=1
p8_z4_w4_i1: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=1 -G SET_T=3 -G SET_P=8 -G SET_Z=4
p8_z2_w4_i1_j3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=1 -G SET_T=3 -G SET_P=8 -G SET_Z=2 -G SET_J=3
w16_i2: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=16 -G SET_I=2 -G SET_T=3
w9_i3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=9 -G SET_I=3 -G SET_T=3
w12_i2_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=12 -G SET_I=2 -G SET_T=3 -G SWITCH_J=1 -G SWITCH_PM=1
p8_z4_w16_i1: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=16 -G SET_I=1 -G SET_T=3 -G SET_P=8 -G SET_Z=4
r1_w4_i3: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3
r1_w5_i3: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=5 -G SET_I=3 -G SET_T=3
r1_w8_i2: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3
r1_w4_i3_j3: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3 -G SET_J=3
r1_w8_i2_jx: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3 -G SWITCH_J=1 -G SWITCH_PM=1
r1_z2_w4_i3: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=3 -G SET_T=3 -G SET_Z=2
r1_z4_w8_i2: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=8 -G SET_I=2 -G SET_T=3 -G SET_Z=4
r1_z6_w5_i3_jx: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=5 -G SET_I=3 -G SET_T=3 -G SET_Z=6 -G SWITCH_J=1 -G SWITCH_PM=1
r1_p8_z4_w4_i1: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=1 -G SET_T=3 -G SET_P=8 -G SET_Z=4
r1_p8_z2_w4_i1_j3: read_slang -DDMG_M=8 -DDMG_R=1 -DFORMAL -f formal/dmg_formal.f --top dmg_formal_core -G EXIT_ORDER=0 -G SET_W=4 -G SET_I=1 -G SET_T=3 -G SET_P=8 -G SET_Z=2 -G SET_J=3
hierarchy -top dmg_formal_core
proc
flatten
# Free visit flags, so a skip may fall on any issue that the rule allows
cutpoint w:u_core.wb_flags
delete -output
opt_clean
prep -top dmg_formal_core
opt -full
memory_map
opt_clean

[files]
rtl
formal
