# -----------------------------------------------------------------------------
# port_shares.tcl
# Arrival share of each signal between units
# -----------------------------------------------------------------------------

# The share a of a signal is the fraction of the clock period after the edge
# at which it is due at the unit border. Its sender gets a of the period for
# the path to the output, and its receiver gets the rest. A feedthrough from
# input p to output q gets the difference of their shares. Each entry is a
# port name pattern, or a unit and a port where one name carries different
# signals in two units. The first entry that matches counts, and a port that
# matches none takes the default.

set ::port_share_default 0.50

set ::port_shares {
  strap_*                     0.00
  rst_n                       0.30

  rn_hn_*                     0.30
  io_hn_*                     0.30
  apb_hn_*                    0.30
  mem_hn_*                    0.30
  mem_slc_*                   0.30
  hn_rn_*                     0.70
  hn_io_*                     0.70
  hn_apb_*                    0.70
  hn_irq                      0.70
  hn_mem_*                    0.70
  slc_mem_*                   0.70

  port_fab_dati               0.15
  port_fab_dati_valid         0.15
  fab_port_dati_ready         0.55
  port_fab_rspi               0.20
  port_fab_rspi_valid         0.20
  fab_port_rspi_ready         0.60
  fab_port_rspo_valid         0.25
  port_fab_rspo_ready         0.55
  port_fab_req                0.60
  port_fab_req_valid          0.60

  fab_slc_rsp                 0.30
  fab_slc_rsp_valid           0.30
  fab_trk_ack                 0.38
  fab_trk_ack_valid           0.38
  fab_snp_rsp                 0.38
  fab_snp_rsp_valid           0.38
  fab_slc_dat_valid           0.30
  snp_trk_dat_valid           0.30
  fab_trk_dat_valid           0.40
  snp_fab_snp                 0.55
  slc_fab_snp                 0.55

  mem_trk_buf_wr_valid        0.25
  da_trk_buf_wr_valid         0.25
  atomic_trk_rsp_valid        0.25
  trk_fab_dat_ready           0.40
  trk_snp_dat_ready           0.45
  fab_snp_dat_valid           0.45
  trk_mem_buf_wr_ready        0.55
  trk_atomic_rsp_ready        0.40
  atomic_trk_req_ready        0.55

  da_dout_valid               0.30
  mem_dout_valid              0.30
  trk_dout_valid              0.30
  dout_da_ready               0.42

  mem_trk_evt_entry           0.30
  da_trk_evt_entry            0.30
  trk_mem_evt_fill            0.75
  trk_da_evt_fill             0.75

  da_pipe_space               0.25
  mem_pipe_wbb_avail          0.25
  trk_pipe_binv_avail         0.25
  trk_pipe_cam_hit            0.25
  mem_pipe_wbb_slot           0.30
  pipe_trk_result             0.55
  lhn_tracker/pipe_trk_result_valid 0.58
  pipe_snp_req_valid          0.55
  pipe_mem_rd_valid           0.55
  pipe_mem_wbb_alloc_valid    0.50
  pipe_da_req_valid           0.55
  pipe_trk_binv_valid         0.45
  pipe_trk_binv               0.45
  pipe_da_req                 0.45

  trk_mem_wr                  0.45
  da_mem_wbb_valid            0.35
  mem_trk_wr_ready            0.75
  trk_da_wr_valid             0.35
  trk_da_wr                   0.40
  da_trk_wr_ready             0.80

  pipe_trk_busy               0.35
  pipe_maint_busy             0.35
  lhn_pipe/trk_pipe_pass_valid 0.64
  lhn_pipe/trk_pipe_pass      0.64
  trk_pipe_pass_valid         0.30
  maint_trk_stall             0.60
  maint_pipe_pass_valid       0.60
  maint_trk_pass_valid        0.60
  maint_pipe_pass             0.20
  maint_trk_pass_set          0.20
  maint_trk_req_valid         0.20
  maint_trk_req_line          0.20
  maint_trk_req_inv           0.20
  maint_trk_hold_valid        0.20
  maint_trk_hold_group        0.20
  maint_trk_bank_block        0.20
  maint_trk_pass_armed        0.20
  trk_maint_req_ready         0.50
  trk_maint_idle              0.40
  maint_mem_drain_mark        0.55

  cfg_slc_cfg                 0.40
  cfg_da_cfg                  0.40

  cfg_port_init_done          0.45
  pipe_init_done              0.45
  init_done                   0.45
}

# Share of one port bit of a unit
proc port_share {unit port} {
  regsub {\[.*$} $port {} name
  foreach {pattern share} $::port_shares {
    if {[string match $pattern "$unit/$name"] || [string match $pattern $name]} {
      return $share
    }
  }
  return $::port_share_default
}
