[tasks]
pdr
reach
across_swaps

[options]
pdr: mode prove
pdr: timeout 600
reach: mode cover
reach: depth 24
reach: timeout 120
across_swaps: mode prove
across_swaps: timeout 600

[engines]
pdr: abc pdr
reach: smtbmc yices
across_swaps: abc pdr

[script]
pdr: read_slang -D SYNTHESIS cht_pkg.sv cht_regs_counters.sv cht_regs_core.sv cht_regs_bank_props.sv --top cht_regs_bank_props
reach: read_slang -D SYNTHESIS cht_pkg.sv cht_regs_counters.sv cht_regs_core.sv cht_regs_bank_props.sv --top cht_regs_bank_props
across_swaps: read_slang -D SYNTHESIS -D ACROSS_SWAPS cht_pkg.sv cht_regs_counters.sv cht_regs_core.sv cht_regs_bank_props.sv --top cht_regs_bank_props
prep -top cht_regs_bank_props

[files]
cht_pkg.sv
cht_regs_counters.sv
cht_regs_core.sv
cht_regs_bank_props.sv
