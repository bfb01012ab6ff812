+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_msg_store.sv
dv/unit/dmg_msg_store_tb.sv
