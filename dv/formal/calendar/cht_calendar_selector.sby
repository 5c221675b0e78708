[tasks]
member
group
link
bound
reach_group
reach_member

[options]
member: mode prove
member: timeout 600
group: mode prove
group: timeout 600
link: mode prove
link: depth 4
link: timeout 600
bound: mode prove
bound: depth 4
bound: timeout 600
reach_group: mode cover
reach_group: depth 12
reach_group: timeout 300
reach_member: mode cover
reach_member: depth 36
reach_member: timeout 600

[engines]
member: abc dc2; scorr; dc2; pdr
group: abc pdr
link: smtbmc yices
bound: smtbmc yices
reach_group: smtbmc yices
reach_member: smtbmc --nounroll yices

[script]
member: read_slang -D SYNTHESIS -D MEMBER_LEMMA cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
reach_member: read_slang -D SYNTHESIS -D MEMBER_LEMMA cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
group: read_slang -D SYNTHESIS -D GROUP_LEMMA cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
reach_group: read_slang -D SYNTHESIS -D GROUP_LEMMA cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
link: read_slang -D SYNTHESIS -D LINK_LEMMA cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
bound: read_slang -D SYNTHESIS cht_rr_arb.sv cht_calendar_selector.sv cht_calendar_selector_props.sv --top cht_calendar_selector_props
prep -top cht_calendar_selector_props

[files]
cht_rr_arb.sv
cht_calendar_selector.sv
cht_calendar_selector_props.sv
