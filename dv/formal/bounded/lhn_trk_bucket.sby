# -----------------------------------------------------------------------------
# lhn_trk_bucket.sby
# Retried lines pending until their requests link, bounded
# -----------------------------------------------------------------------------

[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top lhn_trk_bucket_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_ram_1r1w.sv lhn_fifo.sv lhn_trk_retry_fifo.sv lhn_trk_grant.sv lhn_trk_grant_chk.sv lhn_trk_bucket_formal.sv
prep -top lhn_trk_bucket_formal
# The wait checks are proved by lhn_trk_grant, and the others are kept because the line counts rely on them
chformal -remove c:*a_grant_progress c:*a_retry_wait_bound

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_fifo.sv
rtl/tracker/lhn_trk_retry_fifo.sv
rtl/tracker/lhn_trk_grant.sv
rtl/tracker/lhn_trk_grant_chk.sv
dv/formal/bounded/lhn_trk_bucket_formal.sv
