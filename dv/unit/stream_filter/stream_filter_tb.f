-f rtl/stream_filter/stream_filter.f
dv/unit/stream_filter/cht_stream_filter_tb.sv
