-f rtl/dmg_codec.f
formal/dmg_encoder_props.sv
formal/dmg_enc_formal_core.sv
