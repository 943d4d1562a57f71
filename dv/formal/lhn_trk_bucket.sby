# -----------------------------------------------------------------------------
# lhn_trk_bucket.sby
# Retried lines pending until their requests link
# -----------------------------------------------------------------------------

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The harness's invariants make the line counts inductive, so two steps suffice
read_slang -D FORMAL --top lhn_trk_bucket_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_ram_1r1w.sv lhn_fifo.sv lhn_trk_retry_fifo.sv lhn_trk_grant.sv lhn_trk_grant_chk.sv lhn_trk_bucket_inv.sv lhn_trk_bucket_formal.sv
prep -top lhn_trk_bucket_formal
# The grant order, the reserved entry, the link order and the wait checks are proved by lhn_trk_grant
chformal -remove c:*a_grant_order c:*a_grant_entry c:*a_link_order c:*a_grant_progress c:*a_retry_wait_bound

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_fifo.sv
rtl/tracker/lhn_trk_retry_fifo.sv
rtl/tracker/lhn_trk_grant.sv
rtl/tracker/lhn_trk_grant_chk.sv
dv/formal/lhn_trk_bucket_inv.sv
dv/formal/lhn_trk_bucket_formal.sv
