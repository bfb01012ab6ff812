+incdir+rtl
rtl/dmg_pkg.sv
rtl/dmg_reg_pkg.sv
rtl/dmg_qsn_network.sv
rtl/dmg_qsn_shifter.sv
rtl/dmg_check_unit.sv
rtl/dmg_row_processor.sv
rtl/dmg_llr_store.sv
rtl/dmg_msg_store.sv
rtl/dmg_delta_writeback.sv
rtl/dmg_code_table.sv
rtl/dmg_slotter.sv
rtl/dmg_sequencer.sv
rtl/dmg_settle.sv
rtl/dmg_exit_syndrome.sv
rtl/dmg_exit.sv
rtl/dmg_decoder_core.sv
rtl/dmg_reg_events.sv
rtl/dmg_regfile.sv
rtl/dmg_rx_top.sv
