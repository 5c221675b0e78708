[tasks]
bmc
reach

[options]
reach: mode cover
reach: depth 24
reach: timeout 60
bmc: mode bmc
bmc: depth 12
bmc: timeout 120

[engines]
reach: smtbmc yices
bmc: abc bmc3

[script]
read_slang -D SYNTHESIS -G DESCRIPTORS=2 -G TRAFFIC_CLASSES=2 cht_pkg.sv cht_ram_1rw.sv cht_qm_txq_link.sv cht_qm_txq.sv cht_qm_txq_props.sv --top cht_qm_txq_props
prep -top cht_qm_txq_props

[files]
cht_pkg.sv
cht_ram_1rw.sv
cht_qm_txq_link.sv
cht_qm_txq.sv
cht_qm_txq_props.sv
