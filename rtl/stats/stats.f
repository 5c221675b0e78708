-f rtl/common/common.f
rtl/stats/cht_stats_lane.sv
rtl/stats/cht_stats_path.sv
rtl/stats/cht_stats.sv
