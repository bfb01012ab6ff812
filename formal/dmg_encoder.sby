# =============================================================================
# dmg_encoder.sby : encoder beat order and coded grid at M = 8
# =============================================================================

[tasks]
p20
p20_j3
p16
p20_jx
p20_z2
p20_z4_j3
p16_z6
p8_z2
p8_z4_jx
p20_z2_zx
p12
p9_z6_jx

[options]
mode prove
timeout 1800
depth 3

[engines]
smtbmc bitwuzla

[script]
p20: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16
p20_j3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16 -G SET_J=3
p16: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=8 -G SET_P=16 -G SET_L=16
p20_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16 -G SWITCH_J=1 -G SWITCH_PM=1
p20_z2: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16 -G SET_Z=2
p20_z4_j3: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16 -G SET_J=3 -G SET_Z=4
p16_z6: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=8 -G SET_P=16 -G SET_L=16 -G SET_Z=6
p8_z2: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_I=1 -G SET_P=8 -G SET_L=16 -G SET_Z=2
p8_z4_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_I=1 -G SET_P=8 -G SET_L=16 -G SET_Z=4 -G SWITCH_J=1 -G SWITCH_PM=1
p20_z2_zx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=20 -G SET_L=16 -G SET_Z=2 -G SWITCH_Z=1 -G SWITCH_PM=1
p12: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_P=12 -G SET_L=16
p9_z6_jx: read_slang -DDMG_M=8 -DDMG_R=2 -DFORMAL -f formal/dmg_enc_formal.f --top dmg_enc_formal_core -G SET_W=4 -G SET_I=1 -G SET_P=9 -G SET_L=16 -G SET_Z=6 -G SWITCH_J=1 -G SWITCH_PM=1
prep -top dmg_enc_formal_core
flatten
delete -output
opt -full
memory_map
opt_clean

[files]
rtl
formal
