-f rtl/common/common.f
rtl/qm/cht_qm_txq_link.sv
rtl/qm/cht_qm_txq.sv
dv/unit/txq/tb_txq.sv
dv/formal/qm/cht_qm_txq_sva.sv
