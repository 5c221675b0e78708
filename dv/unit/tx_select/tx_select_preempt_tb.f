-f rtl/tx_select/tx_select.f
dv/unit/tx_select/tb_tx_select_preempt.sv
dv/formal/tx_select/cht_tx_select_flight_sva.sv
