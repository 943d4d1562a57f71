# -----------------------------------------------------------------------------
# lhn_trk_link.sby
# Link pops of the linking stage against the credit grants
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_trk_link_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_ram_1r1w.sv lhn_skid.sv lhn_fifo.sv lhn_fifo_chk.sv lhn_trk_retry_fifo.sv lhn_trk_alloc.sv lhn_trk_grant.sv lhn_trk_grant_chk.sv lhn_trk_link_formal.sv
prep -top lhn_trk_link_formal
# The grant's other checks are proved by lhn_trk_grant with free link pops
chformal -remove c:*u_lhn_fifo_chk.* c:*a_grant_order c:*a_grant_entry c:*a_grant_progress c:*a_link_order c:*a_retry_wait_bound c:*a_line_pending c:*a_bucket_count

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_skid.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_fifo_chk.sv
rtl/tracker/lhn_trk_retry_fifo.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_grant.sv
rtl/tracker/lhn_trk_grant_chk.sv
dv/formal/lhn_trk_link_formal.sv
