-f rtl/common/common.f
rtl/stream_filter/cht_stream_filter_table.sv
rtl/stream_filter/cht_stream_filter.sv
