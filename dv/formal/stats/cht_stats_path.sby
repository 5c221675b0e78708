[tasks]
bmc_three three
bmc_two two
reach_three three
reach_two two

[options]
bmc_three: mode bmc
bmc_two: mode bmc
reach_three: mode cover
reach_two: mode cover
bmc_three: depth 22
bmc_two: depth 22
bmc_three: timeout 600
bmc_two: timeout 600
reach_three: depth 24
reach_two: depth 24
reach_three: timeout 120
reach_two: timeout 120

[engines]
bmc_three: abc bmc3
bmc_two: abc bmc3
reach_three: smtbmc yices
reach_two: smtbmc yices

[script]
three: read_slang -D SYNTHESIS -G LANES=3 cht_pkg.sv cht_ram_1rw.sv cht_stats_lane.sv cht_stats_path.sv cht_stats_path_props.sv --top cht_stats_path_props
two: read_slang -D SYNTHESIS -G LANES=2 cht_pkg.sv cht_ram_1rw.sv cht_stats_lane.sv cht_stats_path.sv cht_stats_path_props.sv --top cht_stats_path_props
prep -top cht_stats_path_props

[files]
cht_pkg.sv
cht_ram_1rw.sv
cht_stats_lane.sv
cht_stats_path.sv
cht_stats_path_props.sv
