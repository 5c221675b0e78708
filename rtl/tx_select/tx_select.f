-f rtl/common/common.f
rtl/tx_select/cht_tx_select.sv
