// -----------------------------------------------------------------------------
// coverage.vlt
// Files left out of Verilator coverage
// -----------------------------------------------------------------------------

`verilator_config

// Line and branch points are counted in the design alone, so the testbenches,
// the bound checkers with their reference queue and the memory models are not
// instrumented for them. The cover properties of the checkers are still
// collected.
coverage_off -file "dv/*"
coverage_off -file "*_chk.sv"
coverage_off -file "rtl/common/lhn_ref_queue.sv"
coverage_off -file "rtl/common/models/*"
