rtl/chb_pkg.sv
rtl/chb_sync.sv
rtl/chb_reset_sync.sv
rtl/chb_clock_gate.sv
rtl/chb_full_adder.sv
rtl/chb_ripple_adder.sv
rtl/chb_arb_fixed.sv
rtl/chb_apb_slave.sv
rtl/chb_regs_decode.sv
rtl/chb_regs_settings.sv
rtl/chb_regs_events.sv
rtl/chb_regs_setfile.sv
rtl/chb_regs_trims.sv
rtl/chb_regs_files.sv
rtl/chb_regs_codes.sv
rtl/chb_regs.sv
rtl/chb_margin_agg.sv
rtl/chb_droop_seq.sv
rtl/chb_thermal.sv
rtl/chb_activity_acc.sv
rtl/chb_log_table.sv
rtl/chb_log_conv.sv
rtl/chb_alog_table.sv
rtl/chb_alog_conv.sv
rtl/chb_lns_tables.sv
rtl/chb_lns_unit.sv
rtl/chb_power_conv.sv
rtl/chb_power_store.sv
rtl/chb_power_seq.sv
rtl/chb_limit_seq.sv
rtl/chb_limit_store.sv
rtl/chb_limit_law.sv
rtl/chb_limit_ctrl.sv
rtl/chb_dvfs_core_rails.sv
rtl/chb_dvfs_seq.sv
rtl/chb_ram_1r1w.sv
rtl/chb_telemetry.sv
rtl/chb_top.sv
