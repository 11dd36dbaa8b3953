// ============================================================================
// mhn_env_pkg.sv  Classes of the top-level testbench
// ============================================================================

package mhn_env_pkg;

  // Types and constants only; expected values never come from the design
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  typedef class mhn_axi_mem;

  `include "mhn_env_types.svh"
  `include "mhn_log.svh"
  `include "mhn_req_check.svh"
  `include "mhn_xbar.svh"
  `include "mhn_amo_ref.svh"
  `include "mhn_model.svh"
  `include "mhn_core.svh"
  `include "mhn_io.svh"
  `include "mhn_axi_mem.svh"
  `include "mhn_scoreboard.svh"
  `include "mhn_apb_master.svh"
  `include "mhn_env.svh"

endpackage
