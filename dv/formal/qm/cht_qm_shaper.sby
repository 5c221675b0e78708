[tasks]
pdr
reach

[options]
pdr: mode prove
pdr: timeout 180
reach: mode cover
reach: depth 24
reach: timeout 60

[engines]
pdr: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS -G DESCRIPTORS=2 -G LATENCY_CLASSES=2 cht_pkg.sv cht_ram_1r1w.sv cht_ram_1rw.sv cht_qm_shaper.sv cht_qm_shaper_props.sv --top cht_qm_shaper_props
prep -top cht_qm_shaper_props

[files]
cht_pkg.sv
cht_ram_1r1w.sv
cht_ram_1rw.sv
cht_qm_shaper.sv
cht_qm_shaper_props.sv
