dv/model/cht_model.c
dv/model/cht_model_config.c
dv/model/cht_model_edit.c
dv/model/cht_model_regulator.c
dv/model/cht_model_meter.c
dv/model/cht_model_dpi.c
dv/model/cht_model_select.c
dv/model/cht_model_stats.c
dv/model/cht_model_time_base.c
-LDFLAGS -lz
