rtl/common/cht_pkg.sv
dv/model/test/tb_model_selftest.sv
-f dv/model/model.f
