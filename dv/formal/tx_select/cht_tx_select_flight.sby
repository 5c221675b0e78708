[tasks]
induction
reach
bmc

[options]
induction: mode prove
induction: depth 1
induction: timeout 120
reach: mode cover
reach: depth 24
reach: timeout 120
bmc: mode bmc
bmc: depth 24
bmc: timeout 300

[engines]
induction: smtbmc yices
reach: smtbmc yices
bmc: smtbmc yices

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
