-f rtl/common/common.f
rtl/tx_select/cht_tx_select_pkg.sv
rtl/tx_select/cht_tx_select_tables.sv
rtl/tx_select/cht_tx_select_shaper.sv
rtl/tx_select/cht_tx_select_gate.sv
rtl/tx_select/cht_tx_select_port.sv
rtl/tx_select/cht_tx_select.sv
