-f rtl/qm/qm.f
dv/unit/qm/cht_qm_tb.sv
dv/formal/qm/cht_qm_shaper_sva.sv
dv/formal/common/cht_fifo_sva.sv
dv/formal/common/cht_rr_arb_sva.sv
dv/formal/qm/cht_qm_txq_sva.sv
dv/formal/common/cht_skid_sva.sv
