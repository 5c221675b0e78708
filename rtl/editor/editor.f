-f rtl/common/common.f
rtl/editor/cht_editor_pkg.sv
rtl/editor/cht_editor_crc.sv
rtl/editor/cht_editor_rx.sv
rtl/editor/cht_editor_tag.sv
rtl/editor/cht_editor_tx.sv
rtl/editor/cht_editor.sv
