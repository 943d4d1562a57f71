rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/mem/mem.f
-f rtl/mem/mem_chk.f
dv/unit/mem/tb_mem_if.sv
