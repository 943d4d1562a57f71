rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/data/data.f
-f rtl/data/data_chk.f
dv/common/lhn_tb_secded_pkg.sv
dv/unit/data/tb_slc_data.sv
