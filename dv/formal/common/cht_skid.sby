[tasks]
pdr
reach

[options]
pdr: mode prove
pdr: timeout 120
reach: mode cover
reach: depth 20
reach: timeout 60

[engines]
pdr: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS cht_skid.sv cht_skid_props.sv --top cht_skid_props
prep -top cht_skid_props

[files]
cht_skid.sv
cht_skid_props.sv
