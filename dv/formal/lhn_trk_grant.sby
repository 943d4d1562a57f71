# -----------------------------------------------------------------------------
# lhn_trk_grant.sby
# Credit grant order, exactly-once and wait bound proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_trk_grant_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_ram_1r1w.sv lhn_fifo.sv lhn_fifo_chk.sv lhn_trk_retry_fifo.sv lhn_trk_grant.sv lhn_trk_grant_chk.sv lhn_trk_grant_formal.sv
prep -top lhn_trk_grant_formal
# The retried-line checks are proved by lhn_trk_bucket, whose harness links each line in order
chformal -remove c:*a_line_pending c:*a_bucket_count

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_fifo_chk.sv
rtl/tracker/lhn_trk_retry_fifo.sv
rtl/tracker/lhn_trk_grant.sv
rtl/tracker/lhn_trk_grant_chk.sv
dv/formal/lhn_trk_grant_formal.sv
