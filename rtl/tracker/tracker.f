rtl/tracker/lhn_trk_pkg.sv
rtl/tracker/lhn_trk_entry.sv
rtl/tracker/lhn_trk_retry_fifo.sv
rtl/tracker/lhn_trk_grant.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_issue.sv
rtl/tracker/lhn_trk_query.sv
rtl/tracker/lhn_trk_buf.sv
rtl/tracker/lhn_trk_drain.sv
rtl/tracker/lhn_trk_rsp.sv
rtl/tracker/lhn_trk_event.sv
rtl/tracker/lhn_tracker.sv
