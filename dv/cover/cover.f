dv/cover/lhn_cover_count_pkg.sv
dv/cover/lhn_top_cover.sv
dv/cover/lhn_pipe_cover.sv
dv/cover/lhn_trk_alloc_cover.sv
dv/cover/lhn_trk_grant_cover.sv
dv/cover/lhn_snoop_cover.sv
dv/cover/lhn_io_write_cover.sv
dv/cover/lhn_maint_walk_cover.sv
dv/cover/lhn_cfg_ras_cover.sv
dv/cover/lhn_mem_wr_cover.sv
dv/cover/lhn_req_port_cover.sv
