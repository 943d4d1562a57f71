// -----------------------------------------------------------------------------
// lhn_env_cfg.svh
// Knobs of the top-level environment
// -----------------------------------------------------------------------------

typedef enum int {
  FP_ONE_LINE,
  FP_SMALL,
  FP_LARGE,
  FP_SAME_SLC_SET,
  FP_SAME_SF_SET
} lhn_footprint_e;

// Weights of the requester's choices, indexed by lhn_rn_action_e
typedef enum int {
  ACT_RD_SHARED,
  ACT_RD_UNIQUE,
  ACT_UPGRADE,
  ACT_EVICT,
  ACT_WR_PTL,
  ACT_WR_FULL,
  ACT_ATOMIC,
  ACT_LOAD,
  ACT_STORE,
  ACT_COUNT
} lhn_rn_action_e;

class lhn_env_cfg;

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------

  bit [NUM_REQ_PORTS-1:0] rn_active;
  rand int unsigned       issue_pct;
  rand int unsigned       cache_lines;
  rand int unsigned       max_outstanding;
  rand int unsigned       snp_ready_pct;
  rand int unsigned       rsp_ready_pct;
  rand int unsigned       dat_ready_pct;
  rand int unsigned       ready_low_max;
  rand int unsigned       snp_delay_max;
  rand int unsigned       wb_clean_pct;
  int                     weight[ACT_COUNT];
  bit                     atomics;

  // A resend is queued behind the requester's earlier new requests instead
  // of ahead of them, which obligation 6 also allows
  bit                     resend_behind_new;

  // ---------------------------------------------------------------------------
  // Address footprint
  // ---------------------------------------------------------------------------

  lhn_footprint_e         footprint;
  rand int unsigned       footprint_lines;
  longint unsigned        footprint_seed;

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  rand int unsigned       mem_read_lat_min;
  rand int unsigned       mem_read_lat_max;
  rand int unsigned       mem_write_lat_min;
  rand int unsigned       mem_write_lat_max;
  rand int unsigned       mem_ready_pct;
  int unsigned            mem_err_pct;

  // ---------------------------------------------------------------------------
  // I/O master
  // ---------------------------------------------------------------------------

  bit                     io_active;
  rand int unsigned       io_issue_pct;
  rand int unsigned       io_max_outstanding;
  rand int unsigned       io_ready_pct;
  int unsigned            io_ids;
  int unsigned            io_max_len;

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  longint unsigned        run_cycles;
  longint unsigned        watchdog_cycles;
  longint unsigned        max_cycles;
  bit                     strict_order;
  bit                     final_readback;
  bit                     expect_retries;

  constraint legal_c {
    issue_pct          inside {[1:100]};
    cache_lines        inside {[2:64]};
    max_outstanding    inside {[1:NUM_TXN_IDS]};
    snp_ready_pct      inside {[30:100]};
    rsp_ready_pct      inside {[30:100]};
    dat_ready_pct      inside {[30:100]};
    ready_low_max      inside {[1:32]};
    snp_delay_max      inside {[0:40]};
    wb_clean_pct       inside {[0:100]};
    footprint_lines    inside {[1:8192]};
    mem_read_lat_min   inside {[8:200]};
    mem_read_lat_max   >= mem_read_lat_min;
    mem_read_lat_max   <= 400;
    mem_write_lat_min  inside {[2:200]};
    mem_write_lat_max  >= mem_write_lat_min;
    mem_write_lat_max  <= 400;
    mem_ready_pct      inside {[30:100]};
    io_issue_pct       inside {[1:100]};
    io_max_outstanding inside {[1:IO_READS_MAX]};
    io_ready_pct       inside {[30:100]};
  }

  function new();
    rn_active          = '1;
    issue_pct          = 20;
    cache_lines        = 8;
    max_outstanding    = 8;
    snp_ready_pct      = 100;
    rsp_ready_pct      = 100;
    dat_ready_pct      = 100;
    ready_low_max      = 8;
    snp_delay_max      = 4;
    wb_clean_pct       = 50;
    atomics            = 1'b0;
    resend_behind_new  = 1'b0;
    footprint          = FP_SMALL;
    footprint_lines    = 16;
    footprint_seed     = 1;
    mem_read_lat_min   = 64;
    mem_read_lat_max   = 80;
    mem_write_lat_min  = 16;
    mem_write_lat_max  = 48;
    mem_ready_pct      = 100;
    mem_err_pct        = 0;
    io_active          = 1'b0;
    io_issue_pct       = 5;
    io_max_outstanding = 4;
    io_ready_pct       = 100;
    io_ids             = 4;
    io_max_len         = 16;
    run_cycles         = 8000;
    watchdog_cycles    = 20000;
    max_cycles         = 2000000;
    strict_order       = 1'b1;
    final_readback     = 1'b1;
    expect_retries     = 1'b0;
    weight[ACT_RD_SHARED] = 30;
    weight[ACT_RD_UNIQUE] = 15;
    weight[ACT_UPGRADE]   = 10;
    weight[ACT_EVICT]     = 10;
    weight[ACT_WR_PTL]    = 5;
    weight[ACT_WR_FULL]   = 3;
    weight[ACT_ATOMIC]    = 5;
    weight[ACT_LOAD]      = 20;
    weight[ACT_STORE]     = 20;
  endfunction

  // Back-pressure on every outbound channel and on memory
  function void set_backpressure(int unsigned percent);
    snp_ready_pct = percent;
    rsp_ready_pct = percent;
    dat_ready_pct = percent;
    mem_ready_pct = percent;
    io_ready_pct  = percent;
  endfunction

  function string str();
    return $sformatf({"issue %0d%% cache %0d lines outstanding %0d ready snp/rsp/dat %0d/%0d/%0d ",
                      "footprint %0s x%0d mem %0d-%0d io %0d atomics %0d"},
                     issue_pct, cache_lines, max_outstanding, snp_ready_pct, rsp_ready_pct,
                     dat_ready_pct, footprint.name(), footprint_lines, mem_read_lat_min,
                     mem_read_lat_max, io_active, atomics);
  endfunction
endclass
