-f rtl/stats/stats.f
dv/unit/stats/tb_cht_stats.sv
