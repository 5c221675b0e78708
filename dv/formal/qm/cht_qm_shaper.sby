[tasks]
pdr
reach
bmc
reach_deep

[options]
pdr: mode prove
pdr: timeout 180
reach: mode cover
reach: depth 24
reach: timeout 60
bmc: mode bmc
bmc: depth 13
bmc: timeout 120
reach_deep: mode cover
reach_deep: depth 13
reach_deep: timeout 60

[engines]
pdr: abc pdr
reach: smtbmc yices
bmc: abc bmc3
reach_deep: smtbmc yices

[script]
pdr: read_slang -D SYNTHESIS -G DESCRIPTORS=2 -G LATENCY_CLASSES=2 cht_pkg.sv cht_ram_1r1w.sv cht_ram_1rw.sv cht_qm_shaper.sv cht_qm_shaper_props.sv --top cht_qm_shaper_props
reach: read_slang -D SYNTHESIS -G DESCRIPTORS=2 -G LATENCY_CLASSES=2 cht_pkg.sv cht_ram_1r1w.sv cht_ram_1rw.sv cht_qm_shaper.sv cht_qm_shaper_props.sv --top cht_qm_shaper_props
bmc: read_slang -D SYNTHESIS -G DESCRIPTORS=4 -G LATENCY_CLASSES=2 cht_pkg.sv cht_ram_1r1w.sv cht_ram_1rw.sv cht_qm_shaper.sv cht_qm_shaper_props.sv --top cht_qm_shaper_props
reach_deep: read_slang -D SYNTHESIS -D SHAPER_DEEP_COVER -G DESCRIPTORS=4 -G LATENCY_CLASSES=2 cht_pkg.sv cht_ram_1r1w.sv cht_ram_1rw.sv cht_qm_shaper.sv cht_qm_shaper_props.sv --top cht_qm_shaper_props
prep -top cht_qm_shaper_props

[files]
cht_pkg.sv
cht_ram_1r1w.sv
cht_ram_1rw.sv
cht_qm_shaper.sv
cht_qm_shaper_props.sv
