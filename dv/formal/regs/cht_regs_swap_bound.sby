[tasks]
pdr
reach
drain_pdr
drain_reach
stuck_reach

[options]
pdr: mode prove
pdr: timeout 600
reach: mode cover
reach: depth 24
reach: timeout 120
drain_pdr: mode prove
drain_pdr: timeout 600
drain_reach: mode cover
drain_reach: depth 24
drain_reach: timeout 120
stuck_reach: mode cover
stuck_reach: depth 70
stuck_reach: timeout 300

[engines]
pdr: abc pdr
drain_pdr: abc pdr
reach: smtbmc yices
drain_reach: smtbmc yices
stuck_reach: smtbmc yices

[script]
pdr: read_slang -D SYNTHESIS cht_regs_swap.sv cht_regs_swap_bound_props.sv --top cht_regs_swap_bound_props
reach: read_slang -D SYNTHESIS cht_regs_swap.sv cht_regs_swap_bound_props.sv --top cht_regs_swap_bound_props
drain_pdr: read_slang -D SYNTHESIS -D DRAIN_LIMIT cht_regs_swap.sv cht_regs_swap_bound_props.sv --top cht_regs_swap_bound_props
drain_reach: read_slang -D SYNTHESIS -D DRAIN_LIMIT cht_regs_swap.sv cht_regs_swap_bound_props.sv --top cht_regs_swap_bound_props
stuck_reach: read_slang -D SYNTHESIS -D OLD_DRAIN cht_regs_swap.sv cht_regs_swap_bound_props.sv --top cht_regs_swap_bound_props
prep -top cht_regs_swap_bound_props

[files]
cht_regs_swap.sv
cht_regs_swap_bound_props.sv
