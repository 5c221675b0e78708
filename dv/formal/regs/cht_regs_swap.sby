[tasks]
pdr
reach

[options]
pdr: mode prove
pdr: timeout 120
reach: mode cover
reach: depth 24
reach: timeout 60

[engines]
pdr: abc pdr
reach: smtbmc yices

[script]
read_slang -D SYNTHESIS cht_regs_swap.sv cht_regs_swap_props.sv --top cht_regs_swap_props
prep -top cht_regs_swap_props

[files]
cht_regs_swap.sv
cht_regs_swap_props.sv
