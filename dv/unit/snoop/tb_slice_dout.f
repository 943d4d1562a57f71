rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
rtl/slice/lhn_slice_dout.sv
-f rtl/slice/slice_chk.f
dv/unit/snoop/tb_slice_dout.sv
