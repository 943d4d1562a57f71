rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/pipe/pipe.f
-f rtl/pipe/pipe_chk.f
rtl/tracker/lhn_trk_pkg.sv
rtl/tracker/lhn_trk_issue.sv
rtl/tracker/lhn_trk_query.sv
dv/unit/trkpipe/tb_trkpipe.sv
