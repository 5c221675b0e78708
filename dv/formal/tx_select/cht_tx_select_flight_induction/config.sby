[options]
mode prove
depth 1
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --blackboxed-module cht_tx_select_gate --blackboxed-module cht_tx_select_shaper cht_pkg.sv cht_tx_select_pkg.sv cht_tx_select_gate.sv cht_tx_select_shaper.sv cht_tx_select_port.sv cht_tx_select_flight_props.sv --top cht_tx_select_flight_props
cutpoint -blackbox
prep -top cht_tx_select_flight_props

[files]
cht_pkg.sv
cht_tx_select_pkg.sv
cht_tx_select_gate.sv
cht_tx_select_shaper.sv
cht_tx_select_port.sv
cht_tx_select_flight_props.sv
