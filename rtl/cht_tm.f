rtl/common/cht_pkg.sv
rtl/common/cht_fifo.sv
rtl/common/cht_skid.sv
rtl/common/cht_rr_arb.sv
rtl/common/cht_stream_mux.sv
rtl/common/cht_ram_1rw.sv
rtl/common/cht_ram_1r1w.sv
rtl/common/cht_ram_1r1w_mask.sv
rtl/common/cht_sync.sv
rtl/common/cht_reset_sync.sv
rtl/time_base/cht_time_base.sv
rtl/regs/cht_regs_apb.sv
rtl/regs/cht_regs_counters.sv
rtl/regs/cht_regs_core.sv
rtl/regs/cht_regs_swap.sv
rtl/regs/cht_regs.sv
rtl/stream_filter/cht_stream_filter_table.sv
rtl/stream_filter/cht_stream_filter.sv
rtl/meter/cht_meter_pkg.sv
rtl/meter/cht_meter_lane.sv
rtl/meter/cht_meter_datapath.sv
rtl/meter/cht_meter.sv
rtl/regulator/cht_damper.sv
rtl/regulator/cht_regulator_state.sv
rtl/regulator/cht_regulator.sv
rtl/qm/cht_qm_pkg.sv
rtl/qm/cht_qm_free_list.sv
rtl/qm/cht_qm_admit.sv
rtl/qm/cht_qm_shaper.sv
rtl/qm/cht_qm_txq_link.sv
rtl/qm/cht_qm_txq.sv
rtl/qm/cht_qm.sv
rtl/calendar/cht_calendar_rank.sv
rtl/calendar/cht_calendar_group.sv
rtl/calendar/cht_calendar_selector.sv
rtl/calendar/cht_calendar_staging.sv
rtl/calendar/cht_calendar.sv
rtl/tx_select/cht_tx_select_pkg.sv
rtl/tx_select/cht_tx_select_tables.sv
rtl/tx_select/cht_tx_select_shaper.sv
rtl/tx_select/cht_tx_select_gate.sv
rtl/tx_select/cht_tx_select_port.sv
rtl/tx_select/cht_tx_select.sv
rtl/editor/cht_editor_pkg.sv
rtl/editor/cht_editor_crc.sv
rtl/editor/cht_editor_rx.sv
rtl/editor/cht_editor_tag.sv
rtl/editor/cht_editor_tx.sv
rtl/editor/cht_editor.sv
rtl/stats/cht_stats_lane.sv
rtl/stats/cht_stats_path.sv
rtl/stats/cht_stats.sv
rtl/top/cht_tm.sv
