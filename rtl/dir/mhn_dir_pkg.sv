// ============================================================================
// mhn_dir_pkg.sv : Types inside the directory pipeline
// ============================================================================

package mhn_dir_pkg;

  import mhn_pkg::*;

  // Operation carried down the pipeline
  typedef struct packed {
    trk_idx_t trk;
    req_op_e  opcode;
    node_id_t src_id;
    line_t    line;
  } dir_stage_op_t;

  // Row without check bits, as decided in D3 and encoded in D4
  typedef struct packed {
    logic [PLRU_W-1:0]     plru;
    entry_t [NUM_WAYS-1:0] entries;
  } dir_data_row_t;

  // D2 results used by the D3 decision
  typedef struct packed {
    logic             hit;
    state_t           prior;
    logic [WAY_W-1:0] way;
    logic             entry_write;
    logic             park;
  } dir_match_t;

endpackage
