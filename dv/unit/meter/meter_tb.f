-f rtl/meter/meter.f
dv/unit/meter/cht_meter_tb.sv
