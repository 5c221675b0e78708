-f rtl/qm/qm.f
dv/unit/qm/cht_qm_tb.sv
