dv/model/cht_model.c
dv/model/cht_model_config.c
dv/model/cht_model_edit.c
dv/model/cht_model_meter.c
dv/model/cht_model_dpi.c
-LDFLAGS -lz
