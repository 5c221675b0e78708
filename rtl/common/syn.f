rtl/common/cht_ram_1rw_tiles.sv
rtl/common/cht_ram_1r1w_tiles.sv
rtl/common/cht_ram_1r1w_mask_tiles.sv
rtl/common/cht_ram_macro_1rw.sv
