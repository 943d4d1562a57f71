rtl/tracker/lhn_trk_retry_fifo_chk.sv
rtl/tracker/lhn_trk_alloc_chk.sv
rtl/tracker/lhn_tracker_chk.sv
rtl/tracker/lhn_trk_grant_chk.sv
rtl/tracker/lhn_trk_issue_chk.sv
rtl/tracker/lhn_trk_chain_chk.sv
