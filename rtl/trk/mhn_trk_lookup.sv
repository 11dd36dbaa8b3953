// ============================================================================
// mhn_trk_lookup.sv : Directory lookup issue and cancel
// ============================================================================

module mhn_trk_lookup
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New request in I1
    input  logic     alloc_valid,
    input  trk_idx_t alloc_trk,
    input  req_op_e  alloc_opcode,
    input  node_id_t alloc_src_id,
    input  core_id_t alloc_stash_tgt,
    input  line_t    alloc_line,
    input  logic     haz_trk_chained,
    output logic     alloc_lookup_accepted,

    // Trackers waiting for the port
    input  logic     [NUM_TRK-1:0] entry_lookup_new,
    input  logic     [NUM_TRK-1:0] entry_lookup_prio,
    input  req_op_e                entry_opcode         [NUM_TRK],
    input  node_id_t               entry_src_id         [NUM_TRK],
    input  core_id_t               entry_stash_tgt      [NUM_TRK],
    input  line_t                  haz_trk_line         [NUM_TRK],
    input  dir_op_e                entry_dir_op         [NUM_TRK],
    input  state_t                 entry_state          [NUM_TRK],
    output logic     [NUM_TRK-1:0] entry_lookup_accepted,

    // Stash enable, read at the acceptance of a write stash
    input  logic                 csr_stash_en,
    input  logic [NUM_CORES-1:0] csr_offline_mask,
    output logic                 lookup_plain,

    // Re-install of a CompAck entry
    input  logic     ack_reinstall_valid,
    input  ack_idx_t ack_reinstall_entry,
    input  line_t    ack_reinstall_line,
    input  state_t   ack_reinstall_state,
    output logic     ack_reinstall_ready,

    // Clear operation of a finished back-invalidation
    input  logic         clear_valid,
    input  trk_dir_req_t clear_req,
    output logic         clear_ready,

    // Snoop job budget
    input logic [SNP_JOB_W:0] snp_trk_free_jobs,
    input logic [SNP_JOB_W:0] jobs_held,
    input logic [BINV_W:0] binv_jobs_held,

    // Directory port
    output logic         trk_dir_req_valid,
    output trk_dir_req_t trk_dir_req,
    input  logic         dir_trk_req_ready,
    output logic         trk_dir_kill,
    input  logic         dir_trk_rsp_valid,
    input  dir_res_e     dir_trk_rsp_result
);

  localparam int CountWidth = SNP_JOB_W + 2;

  logic     [   NUM_TRK-1:0] queued_request;
  logic                      queued_any;
  logic                      queued_valid;
  logic     [   NUM_TRK-1:0] queued_grant;
  trk_idx_t                  queued_index;
  logic                      fast_valid;
  logic                      budget_ok;
  logic                      lookup_valid;
  logic                      lookup_accept;
  logic                      lookup_done;
  logic                      accept;
  logic                      fast_accept;
  logic                      kill_q;
  logic     [CountWidth-1:0] lookups_out_q;
  logic     [CountWidth-1:0] lookups_out_next;
  logic     [CountWidth-1:0] budget_used;

  // ==========================================================================
  // Budget
  // ==========================================================================

  // Lookups are counted from acceptance to response, not by stage, because a
  // corrected row and the cancel behind it delay the response. A binv job is
  // made in the D3 of a lookup that parks, so it takes over the place of that
  // lookup.
  assign budget_used = lookups_out_q + CountWidth'(jobs_held) + CountWidth'(binv_jobs_held);
  assign budget_ok   = budget_used < CountWidth'(snp_trk_free_jobs);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Clears go first, then re-installs of CompAck entries, then replays (REPLAY
  // answers included), re-installs of trackers and woken successors, then new
  // lookups
  logic ack_first;
  logic queued_pending;

  assign queued_request = (|entry_lookup_prio) ? entry_lookup_prio : entry_lookup_new;
  assign ack_first      = ack_reinstall_valid;
  assign queued_pending = |queued_request;
  assign queued_any     = queued_pending && !ack_first;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (queued_request),
      .advance    (lookup_accept && queued_any),
      .grant_valid(queued_valid),
      .grant      (queued_grant),
      .grant_index(queued_index)
  );

  // The new request takes the port only when no tracker is waiting for it. A
  // StashOnce makes no lookup before its answer.
  assign fast_valid = alloc_valid && !queued_pending && !ack_first &&
      !op_is_stash_once(alloc_opcode);

  // A clear makes no snoop job, so the budget does not hold it
  assign lookup_valid = budget_ok && (ack_first || queued_valid || fast_valid);
  assign trk_dir_req_valid = clear_valid || lookup_valid;
  assign accept = trk_dir_req_valid && dir_trk_req_ready;
  assign clear_ready = clear_valid && dir_trk_req_ready;
  assign lookup_accept = accept && !clear_valid;
  assign fast_accept = lookup_accept && !queued_pending && !ack_first;
  assign ack_reinstall_ready = lookup_accept && ack_first;

  assign alloc_lookup_accepted = fast_accept;
  assign entry_lookup_accepted = (lookup_accept && queued_any) ? queued_grant : '0;

  // A write stash goes ahead as a lookup from t when stashing is on and t is
  // online, and is otherwise sent, and from then on kept, as the plain write
  core_id_t lookup_tgt;
  dir_op_e  lookup_op;
  logic     stash_go;
  logic     stash_lookup;
  req_op_e  lookup_opcode;
  node_id_t lookup_src_id;

  assign lookup_tgt   = queued_any ? entry_stash_tgt[queued_index] : alloc_stash_tgt;
  assign lookup_op    = queued_any ? entry_dir_op[queued_index] : DIR_OP_LOOKUP;
  assign stash_go     = csr_stash_en && !csr_offline_mask[lookup_tgt];
  assign stash_lookup = !clear_valid && !ack_first && (lookup_op == DIR_OP_LOOKUP) &&
      op_is_stash_write(queued_any ? entry_opcode[queued_index] : alloc_opcode);
  assign lookup_plain = stash_lookup && !stash_go;

  always_comb begin
    lookup_opcode = queued_any ? entry_opcode[queued_index] : alloc_opcode;
    lookup_src_id = queued_any ? entry_src_id[queued_index] : alloc_src_id;
    if (stash_lookup && stash_go) begin
      lookup_src_id = node_id_t'(lookup_tgt);
    end else if (stash_lookup) begin
      lookup_opcode = op_stash_plain(lookup_opcode);
    end
  end

  always_comb begin
    trk_dir_req    = '0;
    trk_dir_req.op = DIR_OP_LOOKUP;
    if (clear_valid) begin
      trk_dir_req = clear_req;
    end else if (ack_first) begin
      trk_dir_req.op         = DIR_OP_REINSTALL;
      trk_dir_req.trk        = trk_idx_t'(ack_reinstall_entry);
      trk_dir_req.line       = ack_reinstall_line;
      trk_dir_req.state      = ack_reinstall_state;
      trk_dir_req.client_ack = 1'b1;
    end else if (queued_any) begin
      trk_dir_req.op     = entry_dir_op[queued_index];
      trk_dir_req.trk    = queued_index;
      trk_dir_req.opcode = lookup_opcode;
      trk_dir_req.src_id = lookup_src_id;
      trk_dir_req.line   = haz_trk_line[queued_index];
      trk_dir_req.state  = entry_state[queued_index];
    end else begin
      trk_dir_req.trk    = alloc_trk;
      trk_dir_req.opcode = lookup_opcode;
      trk_dir_req.src_id = lookup_src_id;
      trk_dir_req.line   = alloc_line;
    end
  end

  // ==========================================================================
  // Cancel and count
  // ==========================================================================

  assign lookup_done = dir_trk_rsp_valid && (dir_trk_rsp_result != DIR_RES_CLEARED);

  always_comb begin
    lookups_out_next = lookups_out_q;
    if (lookup_accept) begin
      lookups_out_next = lookups_out_next + 1'b1;
    end
    if (kill_q) begin
      lookups_out_next = lookups_out_next - 1'b1;
    end
    if (lookup_done) begin
      lookups_out_next = lookups_out_next - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q        <= 1'b0;
      lookups_out_q <= '0;
    end else begin
      kill_q        <= fast_accept && haz_trk_chained;
      lookups_out_q <= lookups_out_next;
    end
  end

  assign trk_dir_kill = kill_q;

endmodule
