+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_llr_store.sv
rtl/dmg_delta_writeback.sv
dv/unit/dmg_delta_writeback_tb.sv
