-f rtl/editor/editor.f
dv/unit/editor/cht_editor_tb.sv
dv/unit/editor/cht_editor_zlib.c
-LDFLAGS -lz
