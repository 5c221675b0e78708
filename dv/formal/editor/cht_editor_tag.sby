[tasks]
pdr
induction
reach

[options]
pdr: mode prove
pdr: timeout 120
induction: mode prove
induction: depth 8
induction: timeout 120
reach: mode cover
reach: depth 40
reach: timeout 120

[engines]
pdr: abc pdr
induction: smtbmc yices
reach: smtbmc yices

[script]
read_slang cht_pkg.sv cht_editor_pkg.sv cht_editor_tag.sv cht_editor_tag_props.sv --top cht_editor_tag_props
prep -top cht_editor_tag_props

[files]
cht_pkg.sv
cht_editor_pkg.sv
cht_editor_tag.sv
cht_editor_tag_props.sv
