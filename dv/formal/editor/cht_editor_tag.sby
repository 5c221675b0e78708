[tasks]
pdr
induction
reach

[options]
pdr: mode prove
induction: mode prove
induction: depth 8
reach: mode cover
reach: depth 40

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
