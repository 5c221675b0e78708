-f rtl/common/common.f
rtl/time_base/cht_time_base.sv
