// ============================================================================
// mhn_dir_pkg.sv : Types inside the directory pipeline
// ============================================================================

package mhn_dir_pkg;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  typedef logic [VIC_W-1:0] vic_idx_t;

  // Banks: the low set bits select the bank and the rest the row in it
  localparam int BANK_ROW_W = $clog2(DIR_BANK_ROWS);

  typedef logic [DIR_BANK_W-1:0] bank_idx_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;

  // Each function reads only its part of the set index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_idx_t set_bank(set_idx_t set);
    return set[DIR_BANK_W-1:0];
  endfunction

  function automatic bank_row_t set_row(set_idx_t set);
    return set[SET_W-1:DIR_BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Purge share of the port: one grant in PURGE_SHARE goes to a waiting purge
  localparam int PURGE_SHARE = 4;
  localparam int PURGE_SHARE_W = $clog2(PURGE_SHARE);

  typedef logic [PURGE_SHARE_W-1:0] share_count_t;

  // ==========================================================================
  // Operation carried down the pipeline
  // ==========================================================================

  // Each kind of operation reads its own fields, so they share one field:
  // the opcode and source of a lookup, the state of a re-install, the slot,
  // location and owner flag of a clear, and the core of a purge
  localparam int OP_INFO_W = $bits(state_t);

  typedef logic [OP_INFO_W-1:0] op_info_t;

  typedef struct packed {
    req_op_e  opcode;
    node_id_t src_id;
  } lookup_info_t;

  typedef struct packed {
    binv_idx_t slot;
    loc_t      loc;
    logic      owner_valid;
  } clear_info_t;

  typedef struct packed {
    dir_op_e  op;
    trk_idx_t trk;
    line_t    line;
    op_info_t info;
    logic     client_ack;
  } dir_stage_op_t;

  // The request fields that the shared field does not carry go on by name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_info_t request_info(trk_dir_req_t request);
    lookup_info_t lookup;
    clear_info_t  clear;
    lookup.opcode     = request.opcode;
    lookup.src_id     = request.src_id;
    clear.slot        = request.slot;
    clear.loc         = request.loc;
    clear.owner_valid = request.owner_valid;
    unique case (request.op)
      DIR_OP_REINSTALL: return op_info_t'(request.state);
      DIR_OP_CLEAR:     return op_info_t'(clear);
      default:          return op_info_t'(lookup);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each extractor reads only its part of the shared field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_info_t info_lookup(op_info_t info);
    return info[$bits(lookup_info_t)-1:0];
  endfunction

  function automatic clear_info_t info_clear(op_info_t info);
    return info[$bits(clear_info_t)-1:0];
  endfunction

  function automatic state_t info_state(op_info_t info);
    return info;
  endfunction

  function automatic core_id_t info_core(op_info_t info);
    return info[CORE_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row without check bits, as decided in D3 and encoded in D4
  typedef struct packed {
    logic [PLRU_W-1:0]     plru;
    entry_t [NUM_WAYS-1:0] entries;
  } dir_data_row_t;

  // D2 results of the row, used by the D3 decision. The prior state is that
  // of the way or of the victim entry that holds the line.
  typedef struct packed {
    logic             hit;
    logic             pinned;
    binv_idx_t        pin_slot;
    state_t           prior;
    logic [WAY_W-1:0] way;
    logic             free_valid;
    logic [WAY_W-1:0] free_way;
    logic             evict_valid;
    logic [WAY_W-1:0] evict_way;
    logic             miss_allocates;
  } dir_match_t;

  // Victim directory choices for the D3 decision. The free and refill
  // entries are already moved to the second candidate where the commit of
  // the operation ahead took the first. A taken hit entry or target makes
  // the operation replay.
  typedef struct packed {
    logic      hit;
    logic      draining;
    vic_idx_t  hit_index;
    binv_idx_t drain_slot;
    logic      free_valid;
    vic_idx_t  free_index;
    logic      refill_valid;
    vic_idx_t  refill_index;
    logic      target_valid;
    vic_idx_t  target_index;
    logic      hit_taken;
    logic      target_taken;
  } vic_match_t;

  // Victim entry change decided in D3. A commit that keeps the line of the
  // entry (marking it draining, or an update in place) leaves the registered
  // match of the next operation standing.
  typedef struct packed {
    logic       write;
    vic_idx_t   index;
    vic_entry_t entry;
    logic       keep_line;
    logic       touch;
  } vic_commit_t;

  // Purge edit of every valid victim entry of one set, in D3
  typedef struct packed {
    logic     valid;
    set_idx_t set;
    core_id_t core;
  } vic_purge_t;

endpackage
