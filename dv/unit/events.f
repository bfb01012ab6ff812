-f rtl/dmg_rx.f
dv/unit/dmg_events_tb.sv
