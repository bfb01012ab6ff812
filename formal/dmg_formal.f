-f rtl/dmg_rx.f
+incdir+formal
formal/dmg_exit_order_props.sv
formal/dmg_exit_order_invariants.sv
formal/dmg_window_copy_props.sv
formal/dmg_writeback_props.sv
formal/dmg_writeback_invariants.sv
formal/dmg_skip_props.sv
formal/dmg_settle_props.sv
formal/dmg_formal_start.sv
formal/dmg_formal_core.sv
