+define+LHN_ASAP7_MACROS
rtl/common/lhn_ram_macro_pkg.sv
rtl/common/lhn_ram_sp_tiles.sv
rtl/common/lhn_ram_1r1w_tiles.sv
