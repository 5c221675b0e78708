-f rtl/cht_tm.f
-f dv/model/model.f
+incdir+dv/tb
dv/tb/cht_scoreboard.sv
dv/tb/cht_tb_if.sv
dv/tb/cht_tb_qm_probe.sv
dv/tb/cht_tb_models.sv
dv/tb/cht_tb_txq_probe.sv
dv/tb/cht_tb_priority.sv
dv/tb/cht_tb_env.sv
dv/tb/cht_tb_tests.sv
dv/tb/cht_tb_tests_regulator.sv
dv/tb/cht_tb_tests_meter.sv
dv/tb/cht_tb_tests_hold.sv
dv/tb/cht_tb_tests_resid.sv
dv/tb/cht_tb_tests_meet.sv
dv/tb/cht_tb_tests_egress.sv
dv/tb/cht_tb_tests_ingress.sv
dv/tb/cht_tb_tests_edge.sv
dv/tb/cht_tb_tests_step.sv
dv/tb/cht_tb_tests_preempt.sv
dv/tb/tb_cht_tm.sv
dv/tb/cht_tb_dpi.c
-LDFLAGS -lz
