-f rtl/common/common.f
rtl/regulator/cht_damper.sv
rtl/regulator/cht_regulator_state.sv
rtl/regulator/cht_regulator.sv
