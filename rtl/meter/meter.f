-f rtl/common/common.f
rtl/meter/cht_meter_pkg.sv
rtl/meter/cht_meter_lane.sv
rtl/meter/cht_meter_datapath.sv
rtl/meter/cht_meter.sv
