-f rtl/common/common.f
rtl/qm/cht_qm_pkg.sv
rtl/qm/cht_qm_free_list.sv
rtl/qm/cht_qm_admit.sv
rtl/qm/cht_qm_shaper.sv
rtl/qm/cht_qm_txq_link.sv
rtl/qm/cht_qm_txq.sv
rtl/qm/cht_qm.sv
