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
read_slang -D SYNTHESIS cht_fifo.sv cht_fifo_props.sv --top cht_fifo_props
prep -top cht_fifo_props

[files]
cht_fifo.sv
cht_fifo_props.sv
