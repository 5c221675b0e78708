-f rtl/meter/meter.f
dv/unit/meter/cht_meter_directed_tb.sv
