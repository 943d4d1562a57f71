// -----------------------------------------------------------------------------
// lhn_env_pkg.sv
// Classes of the top-level verification environment
// -----------------------------------------------------------------------------

// The linter follows no use or assignment of a class member made through an
// object handle, and checks the classes of each included file against its
// name, so these three rules are off for the classes of the environment.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// verilator lint_off DECLFILENAME

package lhn_env_pkg;
  import lhn_pkg::*;

  `include "lhn_tb_util.svh"
  `include "lhn_env_cfg.svh"
  `include "lhn_decide.svh"
  `include "lhn_ref_types.svh"
  `include "lhn_serial_checker.svh"
  `include "lhn_ref_home.svh"
  `include "lhn_rn_model.svh"
  `include "lhn_mem_model.svh"
  `include "lhn_io_master.svh"
  `include "lhn_apb_driver.svh"
  `include "lhn_monitor.svh"
  `include "lhn_grant_checker.svh"
  `include "lhn_env.svh"

endpackage

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
// verilator lint_on DECLFILENAME
