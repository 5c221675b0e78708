-f rtl/regulator/regulator.f
dv/unit/regulator/cht_regulator_tb.sv
