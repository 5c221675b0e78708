[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
prove: timeout 600
reach: mode cover
reach: depth 8
reach: timeout 120

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS cht_pkg.sv cht_regs_counters.sv cht_regs_counters_props.sv --top cht_regs_counters_props
prep -top cht_regs_counters_props

[files]
cht_pkg.sv
cht_regs_counters.sv
cht_regs_counters_props.sv
