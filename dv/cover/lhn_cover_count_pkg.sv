// -----------------------------------------------------------------------------
// lhn_cover_count_pkg.sv
// Cover event counts read by directed tests
// -----------------------------------------------------------------------------

// The cover modules of every slice add to these counts, so that a directed
// test can check that its case happened without naming the design hierarchy.
package lhn_cover_count_pkg;

  int unsigned sf_claims;
  int unsigned sf_victims;
  int unsigned wbb_full_cycles;
  int unsigned write_table_full_cycles;
  int unsigned binv_pool_full_cycles;
  int unsigned request_all_slices_valid_cycles;
  int unsigned request_all_slices_cycles;

  function automatic void add_sf_claim();
    sf_claims++;
  endfunction

  function automatic void add_sf_victim();
    sf_victims++;
  endfunction

  function automatic void add_wbb_full();
    wbb_full_cycles++;
  endfunction

  function automatic void add_write_table_full();
    write_table_full_cycles++;
  endfunction

  function automatic void add_binv_pool_full();
    binv_pool_full_cycles++;
  endfunction

  function automatic void add_request_all_slices_valid();
    request_all_slices_valid_cycles++;
  endfunction

  function automatic void add_request_all_slices();
    request_all_slices_cycles++;
  endfunction

endpackage
