rtl/common/cht_pkg.sv
rtl/common/cht_fifo.sv
rtl/common/cht_skid.sv
rtl/common/cht_rr_arb.sv
rtl/common/cht_stream_mux.sv
rtl/common/cht_ram_1rw.sv
rtl/common/cht_ram_1r1w.sv
rtl/common/cht_ram_1r1w_mask.sv
rtl/common/cht_sync.sv
rtl/common/cht_reset_sync.sv
