rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/pipe/pipe.f
-f rtl/common/common_chk.f
-f rtl/pipe/pipe_chk.f
dv/unit/pipe/tb_pipe_ref_pkg.sv
dv/unit/pipe/tb_pipe.sv
