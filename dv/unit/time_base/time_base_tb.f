-f rtl/time_base/time_base.f
dv/unit/time_base/cht_time_base_tb.sv
