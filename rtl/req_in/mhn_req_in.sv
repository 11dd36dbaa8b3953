// ============================================================================
// mhn_req_in.sv : Request intake, field checks, retry and credits
// ============================================================================

module mhn_req_in
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  slice_idx_t                     strap_slice_idx,
    // verilator lint_off UNUSEDSIGNAL
    // The tracker's RSP out arbiter fills in the source node
    input  node_id_t                       strap_node_id,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           req_in_valid,
    output logic                           req_in_ready,
    input  req_flit_t                      req_in_flit,
    input  logic                           csr_req_open,
    input  logic           [NUM_CORES-1:0] csr_offline_mask,
    input  logic           [  NUM_TRK-1:0] trk_req_free,
    output req_trk_alloc_t                 req_trk_alloc,
    output logic                           req_trk_rsp_valid,
    output req_rsp_t                       req_trk_rsp,
    input  logic                           trk_req_rsp_ready,
    output logic                           req_csr_accept,
    output logic                           req_csr_retry,
    output logic                           req_csr_err_valid,
    output req_err_log_t                   req_csr_err
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int OwedWidth = 4;
  // A requester holds at most GrantedMax unused CreditGrants. The round-robin
  // skips it beyond that, which keeps the per-requester state at 6 bits.
  localparam int GrantedWidth = 2;
  localparam int CountWidth = TRK_W + 1;
  localparam int RspQueueDepth = 2;
  localparam int GrantQueueDepth = 2;
  localparam int NumErrorKinds = int'(REQERR_OFFLINE) + 1;

  localparam logic [OwedWidth-1:0] OwedMax = '1;
  localparam logic [GrantedWidth-1:0] GrantedMax = '1;
  localparam logic [REQ_IDX_W-1:0] LastRequester = REQ_IDX_W'(NUM_REQ - 1);

  // Queued RetryAck or error Comp
  typedef struct packed {
    node_id_t tgt_id;
    txn_id_t  txn_id;
    logic     is_error;
  } rsp_entry_t;

  localparam int RspEntryWidth = $bits(rsp_entry_t);

  typedef enum logic [1:0] {
    DECIDE_ACCEPT = 2'h0,
    DECIDE_RETRY  = 2'h1,
    DECIDE_ERROR  = 2'h2
  } decision_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Balanced adder tree, so the count is not a 64-deep carry chain
  function automatic logic [CountWidth-1:0] count_ones(logic [NUM_TRK-1:0] bits);
    logic [CountWidth-1:0] partial[NUM_TRK];
    for (int index = 0; index < NUM_TRK; index++) begin
      partial[index] = CountWidth'(bits[index]);
    end
    for (int width = NUM_TRK >> 1; width >= 1; width = width >> 1) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  function automatic trk_idx_t lowest_free(logic [NUM_TRK-1:0] bits);
    trk_idx_t found;
    found = '0;
    for (int index = NUM_TRK - 1; index >= 0; index--) begin
      if (bits[index]) begin
        found = TRK_W'(index);
      end
    end
    return found;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                           intake_open;
  logic                           intake_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The target node of a received flit is ignored
  req_flit_t                      intake_flit;
  // verilator lint_on UNUSEDSIGNAL
  logic                           intake_load;

  node_id_t                       source;
  logic       [    REQ_IDX_W-1:0] requester;
  req_op_e                        opcode;
  logic                           source_is_core;
  logic                           source_is_io;
  logic                           source_is_requester;
  logic                           opcode_plain;
  logic                           opcode_stash;
  logic                           opcode_defined;
  logic                           atomic_size_ok;
  logic                           atomic_aligned;
  logic       [              3:0] align_mask;
  logic                           source_offline;
  logic                           source_has_grant;
  logic       [ 2**REQ_IDX_W-1:0] granted_lookup;
  logic       [NumErrorKinds-1:0] check_fail;
  logic                           any_error;
  req_err_e                       error_kind;

  logic       [   CountWidth-1:0] free_count;
  logic                           alloc_last;
  logic       [   CountWidth-1:0] free_estimate;
  logic       [   CountWidth-1:0] reserved_count;
  logic       [   CountWidth-1:0] reserved_next;
  logic                           tracker_spare;

  decision_e                      decision;
  logic                           needs_response;
  logic                           intake_fire;
  logic                           accept_fire;
  logic                           retry_fire;
  logic                           error_fire;
  logic                           consume_fire;
  logic                           consume_counted;

  logic       [    OwedWidth-1:0] owed_count              [NUM_REQ];
  logic       [ GrantedWidth-1:0] granted_count           [NUM_REQ];
  logic       [      NUM_REQ-1:0] owed_nonzero;
  logic       [      NUM_REQ-1:0] granted_nonzero;
  logic       [      NUM_REQ-1:0] online;
  logic       [      NUM_REQ-1:0] grant_eligible;
  logic                           any_owed;

  logic       [    REQ_IDX_W-1:0] grant_pointer;
  logic       [      NUM_REQ-1:0] grant_upper;
  logic                           grant_found;
  logic       [    REQ_IDX_W-1:0] grant_pick;
  logic       [    REQ_IDX_W-1:0] grant_start;
  logic       [    REQ_IDX_W-1:0] grant_after;
  logic                           grant_candidate_valid;
  logic       [    REQ_IDX_W-1:0] grant_candidate;
  logic       [ 2**REQ_IDX_W-1:0] eligible_lookup;
  logic       [    REQ_IDX_W-1:0] grant_index;
  logic                           grant_fire;

  logic       [    NUM_CORES-1:0] cleanup_pending;
  logic                           cleanup_fire;
  logic       [    NUM_CORES-1:0] cleanup_others;
  logic       [       CORE_W-1:0] cleanup_pick;
  logic                           cleanup_candidate_valid;
  logic       [       CORE_W-1:0] cleanup_index;
  logic       [ GrantedWidth-1:0] cleanup_granted;

  logic                           rsp_push_ready;
  rsp_entry_t                     rsp_push_entry;
  logic                           rsp_head_valid;
  rsp_entry_t                     rsp_head;
  logic                           rsp_pop;
  logic                           grant_push_ready;
  logic                           grant_head_valid;
  logic       [    REQ_IDX_W-1:0] grant_head;
  logic                           grant_pop;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is read only by the bound checker
  logic       [              1:0] rsp_queue_count;
  logic       [              1:0] grant_queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                           send_grant;
  logic                           prefer_grant;
  logic                           out_held;
  logic                           out_held_grant;

  // ==========================================================================
  // I0: intake register
  // ==========================================================================

  // Opening is registered so that REQ stays closed in reset whatever the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open <= 1'b0;
    end else begin
      intake_open <= csr_req_open;
    end
  end

  assign req_in_ready = intake_open && (!intake_valid || intake_fire);
  assign intake_load  = req_in_valid && req_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else if (intake_load || intake_fire) begin
      intake_valid <= intake_load;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_load) begin
      intake_flit <= req_in_flit;
    end
  end

  // ==========================================================================
  // I1: decode and field checks
  // ==========================================================================

  assign source              = intake_flit.src_id;
  assign requester           = source;
  assign opcode              = intake_flit.opcode;
  assign source_is_core      = (source < node_id_t'(NUM_CORES));
  assign source_is_requester = (source < node_id_t'(NUM_REQ));
  assign source_is_io        = source_is_requester && !source_is_core;
  assign opcode_plain        = op_is_core(opcode) || op_is_io(opcode) || op_is_atomic(opcode);
  assign opcode_stash        = op_is_stash_write(opcode) || op_is_stash_once(opcode);
  assign opcode_defined      = opcode_plain || opcode_stash;

  // Atomic operand size and natural alignment
  always_comb begin
    if (opcode == REQ_ATOMIC_COMPARE) begin
      atomic_size_ok = (intake_flit.size >= 3'd1) && (intake_flit.size <= 3'd4);
    end else begin
      atomic_size_ok = (intake_flit.size <= 3'd3);
    end
    unique case (intake_flit.size)
      3'd0:    align_mask = 4'b0000;
      3'd1:    align_mask = 4'b0001;
      3'd2:    align_mask = 4'b0011;
      3'd3:    align_mask = 4'b0111;
      default: align_mask = 4'b1111;
    endcase
    atomic_aligned = ((intake_flit.addr[3:0] & align_mask) == '0);
  end

  assign source_offline   = source_is_core && csr_offline_mask[source[CORE_W-1:0]];
  assign granted_lookup   = {{(2 ** REQ_IDX_W - NUM_REQ) {1'b0}}, granted_nonzero};
  assign source_has_grant = granted_lookup[requester];

  // One bit per kind, in the order of req_err_e
  always_comb begin
    check_fail = '0;
    check_fail[REQERR_OPCODE] = !opcode_defined;
    check_fail[REQERR_CLASS] = (source_is_core && op_is_io(opcode)) ||
        (source_is_core && op_is_stash_write(opcode)) || (source_is_io && op_is_core(opcode));
    check_fail[REQERR_SOURCE] = !source_is_requester;
    check_fail[REQERR_ADDRESS] = (pa_slice(intake_flit.addr) != strap_slice_idx);
    check_fail[REQERR_ATOMIC] = op_is_atomic(opcode) && !(atomic_size_ok && atomic_aligned);
    check_fail[REQERR_CREDIT] = intake_flit.credited && !source_has_grant;
    check_fail[REQERR_OFFLINE] = source_offline;
  end

  assign any_error = |check_fail;

  // Reporting priority: opcode, source, class, offline, address, atomic, credit
  always_comb begin
    if (check_fail[REQERR_OPCODE]) begin
      error_kind = REQERR_OPCODE;
    end else if (check_fail[REQERR_SOURCE]) begin
      error_kind = REQERR_SOURCE;
    end else if (check_fail[REQERR_CLASS]) begin
      error_kind = REQERR_CLASS;
    end else if (check_fail[REQERR_OFFLINE]) begin
      error_kind = REQERR_OFFLINE;
    end else if (check_fail[REQERR_ADDRESS]) begin
      error_kind = REQERR_ADDRESS;
    end else if (check_fail[REQERR_ATOMIC]) begin
      error_kind = REQERR_ATOMIC;
    end else begin
      error_kind = REQERR_CREDIT;
    end
  end

  // ==========================================================================
  // Tracker accounting
  // ==========================================================================

  // The count is registered, so a freed tracker is seen one cycle late and the
  // allocation of the last cycle is taken off. The estimate never exceeds the
  // true free count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
      alloc_last <= 1'b0;
    end else begin
      free_count <= count_ones(trk_req_free);
      alloc_last <= accept_fire;
    end
  end

  assign free_estimate = free_count - CountWidth'(alloc_last);
  assign tracker_spare = (free_estimate > reserved_count);

  // ==========================================================================
  // I1: decision
  // ==========================================================================

  always_comb begin
    if (any_error) begin
      decision = DECIDE_ERROR;
    end else if (intake_flit.credited) begin
      decision = DECIDE_ACCEPT;
    end else if (tracker_spare && !any_owed) begin
      decision = DECIDE_ACCEPT;
    end else begin
      decision = DECIDE_RETRY;
    end
  end

  assign needs_response = (decision != DECIDE_ACCEPT);
  assign intake_fire = intake_valid && (!needs_response || rsp_push_ready);
  assign accept_fire = intake_fire && (decision == DECIDE_ACCEPT);
  assign retry_fire = intake_fire && (decision == DECIDE_RETRY);
  assign error_fire = intake_fire && (decision == DECIDE_ERROR);

  // A credited request gives its reservation up whether it is accepted or refused
  assign consume_fire = intake_fire && intake_flit.credited && source_has_grant;
  // The offline clean-up of the same core returns that reservation itself
  assign consume_counted = consume_fire &&
      !(cleanup_fire && source_is_core && (source[CORE_W-1:0] == cleanup_index));

  // Allocation. A stash carries its target in size and amo_op, which pass
  // through unchanged.
  always_comb begin
    req_trk_alloc        = '0;
    req_trk_alloc.valid  = accept_fire;
    req_trk_alloc.trk    = lowest_free(trk_req_free);
    req_trk_alloc.opcode = opcode;
    req_trk_alloc.src_id = source;
    req_trk_alloc.txn_id = intake_flit.txn_id;
    req_trk_alloc.line   = pa_line(intake_flit.addr);
    req_trk_alloc.offset = intake_flit.addr[LINE_OFS_W-1:0];
    req_trk_alloc.size   = intake_flit.size;
    req_trk_alloc.amo_op = intake_flit.amo_op;
  end

  // Events
  assign req_csr_accept     = accept_fire;
  assign req_csr_retry      = retry_fire;
  assign req_csr_err_valid  = error_fire;
  assign req_csr_err.kind   = error_kind;
  assign req_csr_err.src_id = source;
  assign req_csr_err.opcode = opcode;
  assign req_csr_err.addr   = intake_flit.addr;

  // ==========================================================================
  // Per-requester credit counts
  // ==========================================================================

  for (genvar index = 0; index < NUM_REQ; index++) begin : gen_requester
    localparam logic [REQ_IDX_W-1:0] Index = REQ_IDX_W'(index);

    logic retry_here;
    logic grant_here;
    logic consume_here;
    logic cleanup_here;

    assign retry_here   = retry_fire && (requester == Index);
    assign grant_here   = grant_fire && (grant_index == Index);
    assign consume_here = consume_fire && (requester == Index);
    if (index < NUM_CORES) begin : gen_core
      assign cleanup_here  = cleanup_fire && (cleanup_index == CORE_W'(index));
      assign online[index] = !csr_offline_mask[index];
    end else begin : gen_io
      assign cleanup_here  = 1'b0;
      assign online[index] = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_count[index]    <= '0;
        granted_count[index] <= '0;
      end else if (cleanup_here) begin
        owed_count[index]    <= '0;
        granted_count[index] <= '0;
      end else begin
        // Owed saturates: more than 15 breaks a requester rule
        if (retry_here && !grant_here && (owed_count[index] != OwedMax)) begin
          owed_count[index] <= owed_count[index] + 1'b1;
        end else if (grant_here && !retry_here) begin
          owed_count[index] <= owed_count[index] - 1'b1;
        end
        if (grant_here && !consume_here) begin
          granted_count[index] <= granted_count[index] + 1'b1;
        end else if (consume_here && !grant_here) begin
          granted_count[index] <= granted_count[index] - 1'b1;
        end
      end
    end

    assign owed_nonzero[index] = (owed_count[index] != '0);
    assign granted_nonzero[index] = (granted_count[index] != '0);
    assign grant_eligible[index]  = owed_nonzero[index] && online[index] &&
        (granted_count[index] != GrantedMax);
  end

  assign any_owed = |(owed_nonzero & online);

  // ==========================================================================
  // CreditGrant round-robin over all requesters
  // ==========================================================================

  // The next grantee is picked a cycle ahead, so the 72-way search does not
  // feed the counters in the same cycle. When the pick fires, the search for
  // the following one already starts after it.
  assign grant_after = (grant_candidate == LastRequester) ? '0 : grant_candidate + 1'b1;
  assign grant_start = grant_fire ? grant_after : grant_pointer;

  always_comb begin
    for (int index = 0; index < NUM_REQ; index++) begin
      grant_upper[index] = (REQ_IDX_W'(index) >= grant_start);
    end
  end

  // Eligible requesters at or after the start go first
  always_comb begin
    grant_found = 1'b0;
    grant_pick  = '0;
    for (int index = NUM_REQ - 1; index >= 0; index--) begin
      if (grant_eligible[index]) begin
        grant_found = 1'b1;
        grant_pick  = REQ_IDX_W'(index);
      end
    end
    for (int index = NUM_REQ - 1; index >= 0; index--) begin
      if (grant_eligible[index] && grant_upper[index]) begin
        grant_pick = REQ_IDX_W'(index);
      end
    end
  end

  // The pick is checked again when it fires, because its counts may have moved
  assign eligible_lookup = {{(2 ** REQ_IDX_W - NUM_REQ) {1'b0}}, grant_eligible};
  assign grant_index = grant_candidate;
  assign grant_fire      = grant_candidate_valid && eligible_lookup[grant_candidate] &&
      tracker_spare && grant_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_pointer         <= '0;
      grant_candidate_valid <= 1'b0;
      grant_candidate       <= '0;
    end else begin
      grant_candidate_valid <= grant_found;
      grant_candidate       <= grant_pick;
      if (grant_fire) begin
        grant_pointer <= grant_after;
      end
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // Clean-up of offline cores, one core a cycle. The core is picked a cycle
  // ahead for timing, and the pick skips a core that is cleaned up now.
  always_comb begin
    for (int index = 0; index < NUM_CORES; index++) begin
      cleanup_pending[index] = csr_offline_mask[index] &&
          (owed_nonzero[index] || granted_nonzero[index]);
      cleanup_others[index] = cleanup_pending[index] &&
          !(cleanup_fire && (cleanup_index == CORE_W'(index)));
    end
  end

  always_comb begin
    cleanup_pick = '0;
    for (int index = NUM_CORES - 1; index >= 0; index--) begin
      if (cleanup_others[index]) begin
        cleanup_pick = CORE_W'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleanup_candidate_valid <= 1'b0;
      cleanup_index           <= '0;
    end else begin
      cleanup_candidate_valid <= |cleanup_others;
      cleanup_index           <= cleanup_pick;
    end
  end

  assign cleanup_fire = cleanup_candidate_valid && cleanup_pending[cleanup_index];
  assign cleanup_granted = granted_count[REQ_IDX_W'(cleanup_index)];

  assign reserved_next = reserved_count + CountWidth'(grant_fire) - CountWidth'(consume_counted) -
      (cleanup_fire ? CountWidth'(cleanup_granted) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_count <= '0;
    end else begin
      reserved_count <= reserved_next;
    end
  end

  // ==========================================================================
  // Response queues
  // ==========================================================================

  assign rsp_push_entry.tgt_id   = source;
  assign rsp_push_entry.txn_id   = intake_flit.txn_id;
  assign rsp_push_entry.is_error = (decision == DECIDE_ERROR);

  mhn_fifo #(
      .WIDTH(RspEntryWidth),
      .DEPTH(RspQueueDepth)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(intake_valid && needs_response),
      .push_ready(rsp_push_ready),
      .push_data (rsp_push_entry),
      .pop_valid (rsp_head_valid),
      .pop_ready (rsp_pop),
      .pop_data  (rsp_head),
      .count     (rsp_queue_count)
  );

  mhn_fifo #(
      .WIDTH(REQ_IDX_W),
      .DEPTH(GrantQueueDepth)
  ) u_grant_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_fire),
      .push_ready(grant_push_ready),
      .push_data (grant_index),
      .pop_valid (grant_head_valid),
      .pop_ready (grant_pop),
      .pop_data  (grant_head),
      .count     (grant_queue_count)
  );

  // ==========================================================================
  // RSP out: alternate between the queues, hold the choice while stalled
  // ==========================================================================

  always_comb begin
    if (out_held) begin
      send_grant = out_held_grant;
    end else if (rsp_head_valid && grant_head_valid) begin
      send_grant = prefer_grant;
    end else begin
      send_grant = grant_head_valid;
    end
  end

  assign req_trk_rsp_valid = rsp_head_valid || grant_head_valid;
  assign grant_pop         = trk_req_rsp_ready && grant_head_valid && send_grant;
  assign rsp_pop           = trk_req_rsp_ready && rsp_head_valid && !send_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_grant   <= 1'b0;
      out_held       <= 1'b0;
      out_held_grant <= 1'b0;
    end else begin
      out_held       <= req_trk_rsp_valid && !trk_req_rsp_ready;
      out_held_grant <= send_grant;
      if (rsp_head_valid && grant_head_valid && trk_req_rsp_ready) begin
        prefer_grant <= !send_grant;
      end
    end
  end

  always_comb begin
    req_trk_rsp = '0;
    if (send_grant) begin
      req_trk_rsp.tgt_id = grant_head;
      req_trk_rsp.txn_id = '0;
      req_trk_rsp.opcode = RSP_CREDIT_GRANT;
      req_trk_rsp.err    = ERR_OK;
    end else begin
      req_trk_rsp.tgt_id = rsp_head.tgt_id;
      req_trk_rsp.txn_id = rsp_head.txn_id;
      req_trk_rsp.opcode = rsp_head.is_error ? RSP_COMP : RSP_RETRY_ACK;
      req_trk_rsp.err    = rsp_head.is_error ? ERR_NDERR : ERR_OK;
    end
  end

endmodule
