dv/model/test/tb_model_meter_selftest.sv
-f dv/model/model.f
