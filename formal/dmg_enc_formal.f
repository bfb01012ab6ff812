-f rtl/dmg_codec.f
+incdir+formal
formal/dmg_encoder_props.sv
formal/dmg_encoder_invariants.sv
formal/dmg_formal_start.sv
formal/dmg_enc_formal_core.sv
