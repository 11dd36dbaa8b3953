// ============================================================================
// mhn_trk.sv : Transaction trackers of the slice
// ============================================================================

module mhn_trk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // Intake
    input  req_trk_alloc_t               req_trk_alloc,
    output logic           [NUM_TRK-1:0] trk_req_free,
    input  logic                         req_trk_rsp_valid,
    input  req_rsp_t                     req_trk_rsp,
    output logic                         trk_req_rsp_ready,

    // RSP out
    output logic      rsp_out_valid,
    input  logic      rsp_out_ready,
    output rsp_flit_t rsp_out_flit,

    // RSP in
    input  logic      rsp_in_valid,
    output logic      rsp_in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The target, state and error of a CompAck carry nothing the trackers use
    input  rsp_flit_t rsp_in_flit,
    // verilator lint_on UNUSEDSIGNAL

    // Directory
    output logic         trk_dir_req_valid,
    output trk_dir_req_t trk_dir_req,
    input  logic         dir_trk_req_ready,
    output logic         trk_dir_kill,
    input  logic         dir_trk_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Hit or miss matters only to the directory
    input  dir_trk_rsp_t dir_trk_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output trk_lock_t    trk_dir_lock      [NUM_LOCK],
    input  logic         dir_trk_lost_valid,
    input  dir_ecc_log_t dir_trk_lost,

    // Back-invalidation
    input  logic                           dir_binv_start_valid,
    input  dir_binv_start_t                dir_binv_start,
    output logic            [NUM_BINV-1:0] binv_dir_busy,
    output binv_pin_t                      binv_dir_pin        [NUM_BINV],

    // Snoop engine
    output logic                        trk_snp_job_valid,
    output trk_snp_job_t                trk_snp_job,
    input  logic                        snp_trk_job_ready,
    input  logic          [SNP_JOB_W:0] snp_trk_free_jobs,
    input  logic                        snp_trk_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Dirty snoop data is known from its buffer event, and the owner state is unused
    input  snp_trk_done_t               snp_trk_done,
    // verilator lint_on UNUSEDSIGNAL

    // Data buffer
    output logic                         trk_dat_alloc_valid,
    output agent_t                       trk_dat_alloc_agent,
    output logic                         trk_dat_alloc_operand,
    input  logic                         dat_trk_alloc_ready,
    input  logic          [DATBUF_W-1:0] dat_trk_alloc_line,
    output logic                         trk_dat_send_valid,
    output trk_dat_send_t                trk_dat_send,
    input  logic                         dat_trk_send_ready,
    output logic                         trk_dat_free_valid,
    output logic          [DATBUF_W-1:0] trk_dat_free_line,
    input  logic                         dat_trk_evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Forwarding is taken from the merged snoop result instead
    input  dat_trk_evt_t                 dat_trk_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  trk_idx_t                     dat_trk_rid,
    input  logic                         dat_trk_rlast,
    output trk_dat_rhdr_t                trk_dat_rhdr,
    output dbid_t                        trk_dat_rdbid,
    input  logic                         dat_trk_rbeat_valid,
    output logic                         trk_dat_amo_valid,
    output trk_dat_amo_t                 trk_dat_amo,
    input  logic                         dat_trk_amo_done_valid,
    input  trk_idx_t                     dat_trk_amo_done_trk,

    // Memory master
    output logic        trk_axi_ar_valid,
    output trk_axi_ar_t trk_axi_ar,
    input  logic        axi_trk_ar_ready,
    output logic        trk_axi_aw_valid,
    output trk_axi_aw_t trk_axi_aw,
    input  logic        axi_trk_aw_ready,
    input  logic        axi_trk_b_valid,
    input  axi_trk_b_t  axi_trk_b,

    // Registers
    output logic                 trk_csr_unexp_valid,
    output unexp_log_t           trk_csr_unexp,
    output logic       [TRK_W:0] trk_csr_active
);

  // ==========================================================================
  // Per-tracker nets
  // ==========================================================================

  // Events decoded to trackers
  logic           [ NUM_TRK-1:0] alloc_here;
  logic           [ NUM_TRK-1:0] dir_rsp_here;
  logic           [ NUM_TRK-1:0] snp_done_here;
  logic           [ NUM_TRK-1:0] dat_evt_here;
  logic           [ NUM_TRK-1:0] bresp_here;
  logic           [ NUM_TRK-1:0] comp_ack_here;
  logic           [ NUM_TRK-1:0] job_head_here;
  logic           [ NUM_TRK-1:0] job_sent_here;
  logic           [ NUM_TRK-1:0] lookup_accepted;
  logic           [ NUM_TRK-1:0] buf_granted;
  logic           [ NUM_TRK-1:0] ar_accepted;
  logic           [ NUM_TRK-1:0] aw_accepted;
  logic           [ NUM_TRK-1:0] send_accepted;
  logic           [ NUM_TRK-1:0] free_sent;
  logic           [ NUM_TRK-1:0] rsp_sent;
  logic           [ NUM_TRK-1:0] amo_accepted;
  logic           [ NUM_TRK-1:0] amo_done_here;

  // Tracker state and requests
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker
  trk_phase_e                    entry_phase           [ NUM_TRK];
  // verilator lint_on UNUSEDSIGNAL
  logic           [ NUM_TRK-1:0] entry_idle;
  logic           [ NUM_TRK-1:0] entry_release;
  logic           [ NUM_TRK-1:0] entry_lookup_new;
  logic           [ NUM_TRK-1:0] entry_lookup_prio;
  logic           [ NUM_TRK-1:0] entry_lookup_replay;
  logic           [ NUM_TRK-1:0] entry_expects_ack;
  logic           [ NUM_TRK-1:0] entry_lock_dropped;
  logic           [ NUM_TRK-1:0] entry_buf_want;
  logic           [ NUM_TRK-1:0] entry_ar_want;
  logic           [ NUM_TRK-1:0] entry_aw_want;
  logic           [ NUM_TRK-1:0] entry_send_want;
  logic           [ NUM_TRK-1:0] entry_free_want;
  logic           [ NUM_TRK-1:0] entry_buf_operand;
  logic           [ NUM_TRK-1:0] entry_amo_want;
  logic           [ NUM_TRK-1:0] entry_amo_partial;
  logic           [ NUM_TRK-1:0] entry_rsp_want;
  rsp_op_e                       entry_rsp_opcode      [ NUM_TRK];
  resp_err_e                     entry_rsp_err         [ NUM_TRK];
  rsp_flit_t                     entry_rsp_flit        [ NUM_TRK];

  // Tracker fields
  req_op_e                       entry_opcode          [ NUM_TRK];
  node_id_t                      entry_src_id          [ NUM_TRK];
  txn_id_t                       entry_txn_id          [ NUM_TRK];
  cstate_e                       entry_grant           [ NUM_TRK];
  resp_err_e                     entry_data_err        [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_buf_held;
  logic           [DATBUF_W-1:0] entry_buf_line        [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_operand_line    [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_send_line       [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_free_line       [ NUM_TRK];
  trk_amo_t                      entry_amo             [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_owner_data;
  logic           [ NUM_TRK-1:0] entry_to_buffer;
  logic           [ NUM_TRK-1:0] entry_want_bresp;
  loc_t                          entry_loc             [ NUM_TRK];
  dir_op_e                       entry_dir_op          [ NUM_TRK];
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker
  trk_reinstall_e                entry_reinstall       [ NUM_TRK];
  // verilator lint_on UNUSEDSIGNAL
  state_t                        entry_state           [ NUM_TRK];

  // Hazard chains
  logic                          haz_trk_chained;
  logic           [ NUM_TRK-1:0] haz_trk_woken;
  line_t                         haz_trk_line          [ NUM_TRK];
  line_t                         haz_binv_line         [NUM_BINV];
  logic           [ NUM_TRK-1:0] haz_trk_tail;
  trk_idx_t                      haz_trk_next          [ NUM_TRK];

  // CompAck table
  logic                          reinstall_valid;
  ack_idx_t                      reinstall_entry;
  line_t                         reinstall_line;
  // verilator lint_off UNUSEDSIGNAL
  // The directory finds the lost location from the line
  loc_t                          reinstall_loc;
  // verilator lint_on UNUSEDSIGNAL
  state_t                        reinstall_state;
  logic                          reinstall_ready;
  logic                          ack_offer_valid;
  ack_idx_t                      ack_offer_entry;
  logic                          ack_stream_hit;
  ack_idx_t                      ack_stream_entry;
  line_t                         ack_haz_line          [ NUM_ACK];
  logic           [ NUM_ACK-1:0] ack_haz_tail;
  logic           [ NUM_TRK-1:0] ack_haz_woken;
  logic                          haz_ack_append_valid;
  ack_idx_t                      haz_ack_append_entry;
  trk_idx_t                      haz_ack_append_trk;
  logic           [ NUM_TRK-1:0] entry_handover_ready;
  logic           [ NUM_TRK-1:0] entry_stream_ready;
  logic           [ NUM_TRK-1:0] handover_here;
  ack_idx_t                      handover_entry;

  // Shared events
  logic                          alloc_lookup_accepted;
  logic                          dir_cleared;
  logic                          ack_lock_dropped;
  logic                          wake_now;
  logic                          wake_q;
  logic           [NUM_BINV-1:0] cleared_now;
  logic           [NUM_BINV-1:0] cleared_q;
  logic           [NUM_BINV-1:0] cleared_recent;
  trk_flow_t                     dir_flow;
  trk_flow_var_e                 dir_flow_var;
  logic                          dir_done;
  logic                          dir_has_snoop;
  logic                          fast_ar_accepted;

  // ==========================================================================
  // Hazard chains
  // ==========================================================================

  mhn_haz u_haz (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_haz_arrive_valid  (req_trk_alloc.valid),
      .trk_haz_arrive_trk    (req_trk_alloc.trk),
      .trk_haz_arrive_line   (req_trk_alloc.line),
      .haz_trk_chained       (haz_trk_chained),
      .binv_haz_start_valid  (dir_binv_start_valid),
      .binv_haz_start_slot   (dir_binv_start.slot),
      .binv_haz_start_line   (dir_binv_start.line),
      .binv_haz_clear_valid  (dir_cleared),
      .binv_haz_clear_slot   (dir_trk_rsp.slot),
      .trk_haz_release       (entry_release),
      .haz_trk_woken         (haz_trk_woken),
      .trk_haz_handover      (handover_here),
      .trk_haz_handover_entry(handover_entry),
      .haz_trk_tail          (haz_trk_tail),
      .haz_trk_next          (haz_trk_next),
      .ack_haz_line          (ack_haz_line),
      .ack_haz_tail          (ack_haz_tail),
      .ack_haz_woken         (ack_haz_woken),
      .haz_ack_append_valid  (haz_ack_append_valid),
      .haz_ack_append_entry  (haz_ack_append_entry),
      .haz_ack_append_trk    (haz_ack_append_trk),
      .haz_trk_line          (haz_trk_line),
      .haz_binv_line         (haz_binv_line)
  );

  // ==========================================================================
  // Wake events of parked and waiting trackers
  // ==========================================================================

  localparam int WakeWindow = 3;

  logic                dir_freed;
  logic                ack_lock_moved;
  loc_t                ack_answer_loc;
  logic [NUM_BINV-1:0] cleared_history[WakeWindow];

  assign dir_cleared = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED);

  // A DONE that leaves its line INV after a hit, or that moves a victim
  // entry, frees a location without any lock drop, so it wakes as well
  assign dir_freed = dir_done && ((dir_trk_rsp.hit && !dir_trk_rsp.loc.valid) ||
      dir_trk_rsp.vic_hit);
  assign wake_now = dir_cleared || dir_freed || (|entry_lock_dropped) || ack_lock_dropped ||
      ack_lock_moved;

  always_comb begin
    cleared_now = '0;
    cleared_now[dir_trk_rsp.slot] = dir_cleared;
  end

  // Each tracker notes the wake events since its lookup was accepted. A WAIT
  // names a slot that D1 saw pinned on the lookup's own set, whose clear is
  // ordered with the lookup, so a short history of CLEARED slots suffices.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q    <= 1'b0;
      cleared_q <= '0;
      for (int age = 0; age < WakeWindow; age++) begin
        cleared_history[age] <= '0;
      end
    end else begin
      wake_q             <= wake_now;
      cleared_q          <= cleared_now;
      cleared_history[0] <= cleared_q;
      for (int age = 1; age < WakeWindow; age++) begin
        cleared_history[age] <= cleared_history[age-1];
      end
    end
  end

  always_comb begin
    cleared_recent = '0;
    for (int age = 0; age < WakeWindow; age++) begin
      cleared_recent = cleared_recent | cleared_history[age];
    end
  end

  // ==========================================================================
  // Directory lookups
  // ==========================================================================

  logic         [SNP_JOB_W:0] jobs_held;
  logic         [   BINV_W:0] binv_jobs_held;
  logic                       binv_clear_valid;
  trk_dir_req_t               binv_clear_req;
  logic                       binv_clear_ready;

  mhn_trk_lookup u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (req_trk_alloc.valid),
      .alloc_trk            (req_trk_alloc.trk),
      .alloc_opcode         (req_trk_alloc.opcode),
      .alloc_src_id         (req_trk_alloc.src_id),
      .alloc_line           (req_trk_alloc.line),
      .haz_trk_chained      (haz_trk_chained),
      .alloc_lookup_accepted(alloc_lookup_accepted),
      .entry_lookup_new     (entry_lookup_new),
      .entry_lookup_prio    (entry_lookup_prio),
      .entry_lookup_replay  (entry_lookup_replay),
      .entry_opcode         (entry_opcode),
      .entry_src_id         (entry_src_id),
      .haz_trk_line         (haz_trk_line),
      .entry_dir_op         (entry_dir_op),
      .entry_state          (entry_state),
      .entry_lookup_accepted(lookup_accepted),
      .ack_reinstall_valid  (reinstall_valid),
      .ack_reinstall_entry  (reinstall_entry),
      .ack_reinstall_line   (reinstall_line),
      .ack_reinstall_state  (reinstall_state),
      .ack_reinstall_ready  (reinstall_ready),
      .clear_valid          (binv_clear_valid),
      .clear_req            (binv_clear_req),
      .clear_ready          (binv_clear_ready),
      .snp_trk_free_jobs    (snp_trk_free_jobs),
      .jobs_held            (jobs_held),
      .binv_jobs_held       (binv_jobs_held),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp_result   (dir_trk_rsp.result)
  );

  assign dir_flow      = trk_flow_keep(dir_trk_rsp.flow);
  assign dir_flow_var  = trk_flow_pack(dir_flow);
  assign dir_done      = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE);
  assign dir_has_snoop = (dir_trk_rsp.flow.snp_tgt != TGT_NONE);

  // Way locks of the trackers
  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_lock
    assign trk_dir_lock[index].loc = entry_loc[index];
    assign trk_dir_lock[index].set = line_set(haz_trk_line[index]);
  end

  // ==========================================================================
  // CompAck entries
  // ==========================================================================

  logic      ack_in;
  logic      rsp_claim;
  logic      send_claim;
  logic      stream_claim;
  logic      stream_handover;
  logic      claim_valid;
  trk_idx_t  claim_trk;
  logic      handover_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker
  trk_idx_t  handover_trk;
  // verilator lint_on UNUSEDSIGNAL
  trk_idx_t  rsp_sent_trk;
  trk_idx_t  send_accepted_trk;
  trk_lock_t ack_dir_lock      [NUM_ACK];

  // What a tracker gives its CompAck entry at the hand-over. The entry keeps
  // the state that the lookup wrote, for a re-install.
  typedef struct packed {
    line_t    line;
    loc_t     loc;
    state_t   state;
    core_id_t core;
    logic     tail;
    trk_idx_t next;
  } handover_t;

  logic      [NUM_TRK-1:0] rid_here;
  handover_t               rid_fields;
  handover_t               rsp_fields;
  handover_t               send_fields;
  handover_t               handover_fields;

  // One claim and one hand-over a cycle. A Comp on RSP out goes first, then
  // CompData from the buffer, then the first beat of CompData streamed from
  // memory; a response that loses keeps its tracker index as DBID. A stream
  // that hands over at its last beat keeps the other two off the table.
  assign stream_handover = dat_trk_rbeat_valid && dat_trk_rlast && ack_stream_hit;
  assign rsp_claim = ack_offer_valid && !stream_handover && |(rsp_sent & entry_handover_ready);
  assign send_claim = ack_offer_valid && !stream_handover && !rsp_claim &&
      |(send_accepted & entry_handover_ready);
  assign stream_claim = ack_offer_valid && !rsp_claim && !send_claim && dat_trk_rbeat_valid &&
      !dat_trk_rlast && entry_stream_ready[dat_trk_rid];

  always_comb begin
    rsp_sent_trk      = '0;
    send_accepted_trk = '0;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rsp_sent[index]) rsp_sent_trk = trk_idx_t'(index);
      if (send_accepted[index]) send_accepted_trk = trk_idx_t'(index);
    end
  end

  assign claim_valid = rsp_claim || send_claim || stream_claim;
  assign claim_trk = rsp_claim ? rsp_sent_trk : (send_claim ? send_accepted_trk : dat_trk_rid);

  assign handover_valid = rsp_claim || send_claim || stream_handover;
  assign handover_trk = stream_handover ? dat_trk_rid : claim_trk;
  assign handover_entry = stream_handover ? ack_stream_entry : ack_offer_entry;

  // The fields of each of the three candidates are selected ahead of the
  // claim decision, which arrives late behind the AXI R ID. RSP out and the
  // buffer send each accept one tracker at most, so the masks are one-hot.
  always_comb begin
    rid_here = '0;
    rid_here[dat_trk_rid] = 1'b1;
  end

  assign handover_here = ({NUM_TRK{rsp_claim}} & rsp_sent) |
      ({NUM_TRK{send_claim}} & send_accepted) | ({NUM_TRK{stream_handover}} & rid_here);

  assign rid_fields = '{
          line: haz_trk_line[dat_trk_rid],
          loc: entry_loc[dat_trk_rid],
          state: entry_state[dat_trk_rid],
          core: entry_src_id[dat_trk_rid][CORE_W-1:0],
          tail: haz_trk_tail[dat_trk_rid],
          next: haz_trk_next[dat_trk_rid]
      };
  assign rsp_fields = '{
          line: haz_trk_line[rsp_sent_trk],
          loc: entry_loc[rsp_sent_trk],
          state: entry_state[rsp_sent_trk],
          core: entry_src_id[rsp_sent_trk][CORE_W-1:0],
          tail: haz_trk_tail[rsp_sent_trk],
          next: haz_trk_next[rsp_sent_trk]
      };
  assign send_fields = '{
          line: haz_trk_line[send_accepted_trk],
          loc: entry_loc[send_accepted_trk],
          state: entry_state[send_accepted_trk],
          core: entry_src_id[send_accepted_trk][CORE_W-1:0],
          tail: haz_trk_tail[send_accepted_trk],
          next: haz_trk_next[send_accepted_trk]
      };
  assign handover_fields = rsp_claim ? rsp_fields : (send_claim ? send_fields : rid_fields);

  // Streamed CompData: both beats carry the DBID chosen at the first
  always_comb begin
    trk_dat_rdbid = dbid_t'(dat_trk_rid);
    if (dat_trk_rlast && ack_stream_hit) begin
      trk_dat_rdbid = ack_dbid(ack_stream_entry);
    end else if (!dat_trk_rlast && ack_offer_valid && !rsp_claim && !send_claim &&
                 entry_stream_ready[dat_trk_rid]) begin
      trk_dat_rdbid = ack_dbid(ack_offer_entry);
    end
  end

  logic                 ack_answer;
  logic                 ack_reinstall_done;
  logic                 ack_reinstall_retry;
  logic                 ack_unexp_valid;
  unexp_log_t           ack_unexp;
  // verilator lint_off UNUSEDSIGNAL
  // Table occupancy is read by the bound monitor
  logic       [ACK_W:0] ack_active;
  // verilator lint_on UNUSEDSIGNAL

  mhn_trk_ack u_ack (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ack_trk_offer_valid         (ack_offer_valid),
      .ack_trk_offer_entry         (ack_offer_entry),
      .trk_ack_claim_valid         (claim_valid),
      .trk_ack_claim_trk           (claim_trk),
      .trk_ack_stream_trk          (dat_trk_rid),
      .ack_trk_stream_hit          (ack_stream_hit),
      .ack_trk_stream_entry        (ack_stream_entry),
      .trk_ack_handover_valid      (handover_valid),
      .trk_ack_handover_entry      (handover_entry),
      .trk_ack_handover_line       (handover_fields.line),
      .trk_ack_handover_loc        (handover_fields.loc),
      .trk_ack_handover_state      (handover_fields.state),
      .trk_ack_handover_core       (handover_fields.core),
      .trk_ack_handover_tail       (handover_fields.tail),
      .trk_ack_handover_next       (handover_fields.next),
      .haz_ack_append_valid        (haz_ack_append_valid),
      .haz_ack_append_entry        (haz_ack_append_entry),
      .haz_ack_append_trk          (haz_ack_append_trk),
      .comp_ack_valid              (ack_in),
      .comp_ack_dbid               (rsp_in_flit.dbid),
      .comp_ack_src_id             (rsp_in_flit.src_id),
      .comp_ack_txn_id             (rsp_in_flit.txn_id),
      .ack_haz_woken               (ack_haz_woken),
      .ack_lock_drop               (ack_lock_dropped),
      .ack_dir_lock                (ack_dir_lock),
      .ack_haz_line                (ack_haz_line),
      .ack_haz_tail                (ack_haz_tail),
      .dir_ack_uncorr_valid        (dir_trk_lost_valid),
      .dir_ack_uncorr              (dir_trk_lost),
      .ack_dir_reinstall_valid     (reinstall_valid),
      .ack_dir_reinstall_entry     (reinstall_entry),
      .ack_dir_reinstall_line      (reinstall_line),
      .ack_dir_reinstall_loc       (reinstall_loc),
      .ack_dir_reinstall_state     (reinstall_state),
      .dir_ack_reinstall_ready     (reinstall_ready),
      .dir_ack_reinstall_done      (ack_reinstall_done),
      .dir_ack_reinstall_retry     (ack_reinstall_retry),
      .dir_ack_reinstall_done_entry(ack_idx_t'(dir_trk_rsp.trk)),
      .dir_ack_reinstall_done_loc  (dir_trk_rsp.loc),
      .ack_csr_unexp_valid         (ack_unexp_valid),
      .ack_csr_unexp               (ack_unexp),
      .ack_csr_active              (ack_active)
  );

  // Answers to a re-install of a CompAck entry. PARK without a back-invalidation
  // and WAIT send it again at once, and a PARK that started one waits for the
  // CLEARED that names the entry as owner.
  assign ack_answer = dir_trk_rsp_valid && dir_trk_rsp.client_ack;

  // A re-install DONE that moves an entry's lock frees the lost way, so it
  // wakes parked trackers as a tracker's moved lock does
  assign ack_answer_loc = ack_dir_lock[ack_idx_t'(dir_trk_rsp.trk)].loc;
  assign ack_lock_moved = ack_answer && (dir_trk_rsp.result == DIR_RES_DONE) &&
      ack_answer_loc.valid && (dir_trk_rsp.loc != ack_answer_loc);
  assign ack_reinstall_done = ack_answer && (dir_trk_rsp.result == DIR_RES_DONE);
  assign ack_reinstall_retry = ack_answer &&
      (((dir_trk_rsp.result == DIR_RES_PARK) && !dir_trk_rsp.binv_owner) ||
       (dir_trk_rsp.result == DIR_RES_WAIT) ||
       ((dir_trk_rsp.result == DIR_RES_CLEARED) && dir_trk_rsp.owner_valid));

  for (genvar index = 0; index < NUM_ACK; index++) begin : gen_ack_lock
    assign trk_dir_lock[NUM_TRK+index] = ack_dir_lock[index];
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================

  // A CLEARED response goes to a tracker only when it names an owner
  always_comb begin
    alloc_here = '0;
    dir_rsp_here = '0;
    snp_done_here = '0;
    dat_evt_here = '0;
    bresp_here = '0;
    amo_done_here = '0;
    alloc_here[req_trk_alloc.trk] = req_trk_alloc.valid;
    amo_done_here[dat_trk_amo_done_trk] = dat_trk_amo_done_valid;
    dir_rsp_here[dir_trk_rsp.trk] = dir_trk_rsp_valid && !dir_trk_rsp.client_ack &&
        (!dir_cleared || dir_trk_rsp.owner_valid);
    snp_done_here[agent_trk(snp_trk_done.agent)] = snp_trk_done_valid &&
        !agent_is_binv(snp_trk_done.agent);
    dat_evt_here[agent_trk(dat_trk_evt.agent)] = dat_trk_evt_valid &&
        !agent_is_binv(dat_trk_evt.agent);
    bresp_here[agent_trk(axi_trk_b.agent)] = axi_trk_b_valid && !agent_is_binv(axi_trk_b.agent);
  end

  // ==========================================================================
  // Trackers
  // ==========================================================================

  trk_amo_t alloc_amo;
  logic     amo_partial_any;

  assign alloc_amo.offset = req_trk_alloc.offset;
  assign alloc_amo.size   = req_trk_alloc.size;
  assign alloc_amo.amo_op = req_trk_alloc.amo_op;
  assign amo_partial_any  = |entry_amo_partial;

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_entry
    mhn_trk_entry u_entry (
        .clk                  (clk),
        .rst_n                (rst_n),
        .alloc_valid          (alloc_here[index]),
        .alloc_opcode         (req_trk_alloc.opcode),
        .alloc_src_id         (req_trk_alloc.src_id),
        .alloc_txn_id         (req_trk_alloc.txn_id),
        .alloc_amo            (alloc_amo),
        .alloc_chained        (haz_trk_chained),
        .alloc_lookup_accepted(alloc_lookup_accepted),
        .haz_woken            (haz_trk_woken[index]),
        .wake_event           (wake_q),
        .cleared_event        (cleared_q),
        .cleared_recent       (cleared_recent),
        .lookup_accepted      (lookup_accepted[index]),
        .dir_rsp_valid        (dir_rsp_here[index]),
        .dir_result           (dir_trk_rsp.result),
        .dir_loc              (dir_trk_rsp.loc),
        .dir_flow             (dir_flow),
        .dir_flow_var         (dir_flow_var),
        .dir_has_snoop        (dir_has_snoop),
        .dir_binv_owner       (dir_trk_rsp.binv_owner),
        .dir_slot             (dir_trk_rsp.slot),
        .dir_next             (dir_trk_rsp.flow.next),
        .lost_valid           (dir_trk_lost_valid),
        .lost                 (dir_trk_lost),
        .own_set              (line_set(haz_trk_line[index])),
        .fast_ar_accepted     (fast_ar_accepted),
        .job_at_head          (job_head_here[index]),
        .job_sent             (job_sent_here[index]),
        .snp_done_valid       (snp_done_here[index]),
        .snp_any_fwded        (snp_trk_done.any_fwded),
        .snp_any_data         (snp_trk_done.any_data),
        .buf_granted          (buf_granted[index]),
        .buf_grant_line       (dat_trk_alloc_line),
        .dat_evt_valid        (dat_evt_here[index]),
        .dat_evt_kind         (dat_trk_evt.kind),
        .dat_evt_resp         (dat_trk_evt.resp),
        .dat_evt_pass_dirty   (dat_trk_evt.pass_dirty),
        .dat_evt_err          (dat_trk_evt.err),
        .ar_accepted          (ar_accepted[index]),
        .aw_accepted          (aw_accepted[index]),
        .send_accepted        (send_accepted[index]),
        .free_sent            (free_sent[index]),
        .bresp_valid          (bresp_here[index]),
        .bresp_err            (axi_trk_b.err),
        .amo_partial_any      (amo_partial_any),
        .amo_accepted         (amo_accepted[index]),
        .amo_finished         (amo_done_here[index]),
        .rsp_sent             (rsp_sent[index]),
        .comp_ack             (comp_ack_here[index]),
        .handed_over          (handover_here[index]),
        .phase                (entry_phase[index]),
        .idle                 (entry_idle[index]),
        .release_now          (entry_release[index]),
        .lookup_new           (entry_lookup_new[index]),
        .lookup_prio          (entry_lookup_prio[index]),
        .lookup_replay        (entry_lookup_replay[index]),
        .dir_op               (entry_dir_op[index]),
        .reinstall            (entry_reinstall[index]),
        .state                (entry_state[index]),
        .expects_ack          (entry_expects_ack[index]),
        .lock_dropped         (entry_lock_dropped[index]),
        .handover_ready       (entry_handover_ready[index]),
        .stream_ready         (entry_stream_ready[index]),
        .buf_want             (entry_buf_want[index]),
        .ar_want              (entry_ar_want[index]),
        .aw_want              (entry_aw_want[index]),
        .send_want            (entry_send_want[index]),
        .free_want            (entry_free_want[index]),
        .buf_operand          (entry_buf_operand[index]),
        .amo_want             (entry_amo_want[index]),
        .amo_partial          (entry_amo_partial[index]),
        .rsp_want             (entry_rsp_want[index]),
        .rsp_opcode           (entry_rsp_opcode[index]),
        .rsp_err              (entry_rsp_err[index]),
        .opcode               (entry_opcode[index]),
        .src_id               (entry_src_id[index]),
        .txn_id               (entry_txn_id[index]),
        .grant                (entry_grant[index]),
        .data_err             (entry_data_err[index]),
        .buf_held             (entry_buf_held[index]),
        .buf_line             (entry_buf_line[index]),
        .operand_line         (entry_operand_line[index]),
        .send_line            (entry_send_line[index]),
        .free_line            (entry_free_line[index]),
        .amo                  (entry_amo[index]),
        .owner_data           (entry_owner_data[index]),
        .to_buffer            (entry_to_buffer[index]),
        .want_bresp           (entry_want_bresp[index]),
        .loc                  (entry_loc[index])
    );

    always_comb begin
      entry_rsp_flit[index]        = '0;
      entry_rsp_flit[index].tgt_id = entry_src_id[index];
      entry_rsp_flit[index].src_id = strap_node_id;
      entry_rsp_flit[index].txn_id = entry_txn_id[index];
      entry_rsp_flit[index].opcode = entry_rsp_opcode[index];
      entry_rsp_flit[index].dbid   = dbid_t'(index);
      if (entry_handover_ready[index] && ack_offer_valid && !stream_handover) begin
        entry_rsp_flit[index].dbid = ack_dbid(ack_offer_entry);
      end
      entry_rsp_flit[index].resp = entry_grant[index];
      entry_rsp_flit[index].err  = entry_rsp_err[index];
    end
  end

  // ==========================================================================
  // Intake status
  // ==========================================================================

  logic [TRK_W:0] active_count;

  assign trk_req_free = entry_idle;

  always_comb begin
    active_count = '0;
    for (int index = 0; index < NUM_TRK; index++) begin
      active_count = active_count + (TRK_W + 1)'(!entry_idle[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_csr_active <= '0;
    end else begin
      trk_csr_active <= active_count;
    end
  end

  // ==========================================================================
  // Snoop jobs
  // ==========================================================================

  trk_job_t job_push;
  trk_job_t job_head;
  logic     job_push_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Never low at a push, which the bound checker asserts
  logic     job_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic     job_head_valid;
  logic     job_gate;
  logic     job_pop;

  // The lookup budget keeps a slot free for every job that a lookup can make
  assign job_push_valid   = dir_done && dir_has_snoop;
  assign job_push.trk     = dir_trk_rsp.trk;
  assign job_push.snp_op  = dir_trk_rsp.flow.snp_op;
  assign job_push.snp_tgt = dir_trk_rsp.flow.snp_tgt;
  assign job_push.prior   = dir_trk_rsp.prior;

  mhn_fifo #(
      .WIDTH($bits(trk_job_t)),
      .DEPTH(NUM_SNP_JOBS)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push_valid),
      .push_ready(job_push_ready),
      .push_data (job_push),
      .pop_valid (job_head_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (jobs_held)
  );

  // ==========================================================================
  // Back-invalidation slots
  // ==========================================================================

  logic                        binv_job_valid;
  trk_snp_job_t                binv_job;
  logic                        binv_job_ready;
  logic                        binv_buf_valid;
  agent_t                      binv_buf_agent;
  logic                        binv_buf_ready;
  logic                        binv_free_valid;
  logic         [DATBUF_W-1:0] binv_free_line;
  logic                        binv_free_ready;
  logic                        binv_aw_valid;
  trk_axi_aw_t                 binv_aw;
  logic                        binv_aw_ready;

  mhn_binv u_binv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_binv_start_valid(dir_binv_start_valid),
      .dir_binv_start      (dir_binv_start),
      .binv_dir_busy       (binv_dir_busy),
      .binv_dir_pin        (binv_dir_pin),
      .cleared_valid       (dir_cleared),
      .cleared_slot        (dir_trk_rsp.slot),
      .clear_valid         (binv_clear_valid),
      .clear_req           (binv_clear_req),
      .clear_ready         (binv_clear_ready),
      .haz_binv_line       (haz_binv_line),
      .job_valid           (binv_job_valid),
      .job                 (binv_job),
      .job_ready           (binv_job_ready),
      .jobs_held           (binv_jobs_held),
      .snp_done_valid      (snp_trk_done_valid && agent_is_binv(snp_trk_done.agent)),
      .snp_done_slot       (agent_binv(snp_trk_done.agent)),
      .buf_valid           (binv_buf_valid),
      .buf_agent           (binv_buf_agent),
      .buf_ready           (binv_buf_ready),
      .buf_line            (dat_trk_alloc_line),
      .dat_evt_valid       (dat_trk_evt_valid && agent_is_binv(dat_trk_evt.agent)),
      .dat_evt_slot        (agent_binv(dat_trk_evt.agent)),
      .dat_evt_kind        (dat_trk_evt.kind),
      .dat_evt_pass_dirty  (dat_trk_evt.pass_dirty),
      .free_valid          (binv_free_valid),
      .free_line           (binv_free_line),
      .free_ready          (binv_free_ready),
      .aw_valid            (binv_aw_valid),
      .aw                  (binv_aw),
      .aw_ready            (binv_aw_ready)
  );

  // ==========================================================================
  // Snoop jobs to the engine
  // ==========================================================================

  logic trk_job_valid;
  logic binv_job_turn;
  logic take_binv_job;

  // A tracker snoop that may return data to home waits for its buffer line.
  // Slot jobs bypass the tracker queue, so such a wait never holds them up.
  assign job_gate          = !entry_owner_data[job_head.trk] || entry_buf_held[job_head.trk];
  assign trk_job_valid     = job_head_valid && job_gate;
  assign take_binv_job     = binv_job_valid && (!trk_job_valid || binv_job_turn);

  assign trk_snp_job_valid = trk_job_valid || binv_job_valid;
  assign job_pop           = snp_trk_job_ready && trk_job_valid && !take_binv_job;
  assign binv_job_ready    = snp_trk_job_ready && take_binv_job;

  // The two sources take turns while both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_job_turn <= 1'b0;
    end else if (snp_trk_job_ready && trk_snp_job_valid) begin
      binv_job_turn <= !take_binv_job;
    end
  end

  always_comb begin
    if (take_binv_job) begin
      trk_snp_job = binv_job;
    end else begin
      trk_snp_job.agent   = agent_of_trk(job_head.trk);
      trk_snp_job.snp_op  = job_head.snp_op;
      trk_snp_job.snp_tgt = job_head.snp_tgt;
      trk_snp_job.prior   = job_head.prior;
      trk_snp_job.req_id  = entry_src_id[job_head.trk];
      trk_snp_job.req_txn = entry_txn_id[job_head.trk];
      trk_snp_job.line    = haz_trk_line[job_head.trk];
    end
  end

  always_comb begin
    job_head_here = '0;
    job_sent_here = '0;
    job_head_here[job_head.trk] = job_head_valid;
    job_sent_here[job_head.trk] = job_pop;
  end

  // ==========================================================================
  // Buffer lines and memory
  // ==========================================================================

  // CompData from the buffer takes the offered entry unless a Comp does
  dbid_t entry_send_dbid[NUM_TRK];

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_send_dbid
    assign entry_send_dbid[index] = (entry_handover_ready[index] && ack_offer_valid &&
                                     !stream_handover && !rsp_claim) ?
        ack_dbid(
        ack_offer_entry
    ) : dbid_t'(index);
  end

  mhn_trk_mem u_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_head_here        (job_head_here),
      .entry_buf_want       (entry_buf_want),
      .entry_send_want      (entry_send_want),
      .entry_free_want      (entry_free_want),
      .entry_ar_want        (entry_ar_want),
      .entry_aw_want        (entry_aw_want),
      .entry_buf_line       (entry_buf_line),
      .entry_buf_operand    (entry_buf_operand),
      .entry_send_line      (entry_send_line),
      .entry_free_line      (entry_free_line),
      .entry_amo_want       (entry_amo_want),
      .entry_opcode         (entry_opcode),
      .entry_amo            (entry_amo),
      .entry_operand_line   (entry_operand_line),
      .entry_send_dbid      (entry_send_dbid),
      .entry_src_id         (entry_src_id),
      .entry_txn_id         (entry_txn_id),
      .entry_grant          (entry_grant),
      .entry_data_err       (entry_data_err),
      .entry_to_buffer      (entry_to_buffer),
      .entry_want_bresp     (entry_want_bresp),
      .haz_trk_line         (haz_trk_line),
      .buf_granted          (buf_granted),
      .send_accepted        (send_accepted),
      .free_sent            (free_sent),
      .ar_accepted          (ar_accepted),
      .aw_accepted          (aw_accepted),
      .fast_ar_accepted     (fast_ar_accepted),
      .amo_accepted         (amo_accepted),
      .dir_done             (dir_done),
      .dir_flow             (dir_flow),
      .dir_trk              (dir_trk_rsp.trk),
      .binv_buf_valid       (binv_buf_valid),
      .binv_buf_agent       (binv_buf_agent),
      .binv_buf_ready       (binv_buf_ready),
      .binv_free_valid      (binv_free_valid),
      .binv_free_line       (binv_free_line),
      .binv_free_ready      (binv_free_ready),
      .binv_aw_valid        (binv_aw_valid),
      .binv_aw              (binv_aw),
      .binv_aw_ready        (binv_aw_ready),
      .trk_dat_alloc_valid  (trk_dat_alloc_valid),
      .trk_dat_alloc_agent  (trk_dat_alloc_agent),
      .trk_dat_alloc_operand(trk_dat_alloc_operand),
      .dat_trk_alloc_ready  (dat_trk_alloc_ready),
      .trk_dat_send_valid   (trk_dat_send_valid),
      .trk_dat_send         (trk_dat_send),
      .dat_trk_send_ready   (dat_trk_send_ready),
      .trk_dat_free_valid   (trk_dat_free_valid),
      .trk_dat_free_line    (trk_dat_free_line),
      .dat_trk_rid          (dat_trk_rid),
      .trk_dat_rhdr         (trk_dat_rhdr),
      .trk_dat_amo_valid    (trk_dat_amo_valid),
      .trk_dat_amo          (trk_dat_amo),
      .trk_axi_ar_valid     (trk_axi_ar_valid),
      .trk_axi_ar           (trk_axi_ar),
      .axi_trk_ar_ready     (axi_trk_ar_ready),
      .trk_axi_aw_valid     (trk_axi_aw_valid),
      .trk_axi_aw           (trk_axi_aw),
      .axi_trk_aw_ready     (axi_trk_aw_ready)
  );

  // ==========================================================================
  // RSP out
  // ==========================================================================

  mhn_trk_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .strap_node_id    (strap_node_id),
      .entry_rsp_want   (entry_rsp_want),
      .entry_rsp_flit   (entry_rsp_flit),
      .entry_rsp_sent   (rsp_sent),
      .req_trk_rsp_valid(req_trk_rsp_valid),
      .req_trk_rsp      (req_trk_rsp),
      .trk_req_rsp_ready(trk_req_rsp_ready),
      .rsp_out_valid    (rsp_out_valid),
      .rsp_out_ready    (rsp_out_ready),
      .rsp_out_flit     (rsp_out_flit)
  );

  // ==========================================================================
  // RSP in
  // ==========================================================================

  logic       rsp_in_ready_q;
  logic       rsp_in_fire;
  logic       ack_in_range;
  trk_idx_t   ack_index;
  logic       ack_expected;
  logic       snoop_response;
  logic       unexp_now;
  logic       unexp_valid_q;
  unexp_log_t unexp_q;

  // CompAck finds its tracker by DBID; snoop responses belong to mhn_snp
  assign rsp_in_fire = rsp_in_valid && rsp_in_ready_q;
  assign ack_in = rsp_in_fire && (rsp_in_flit.opcode == RSP_COMP_ACK);
  assign ack_in_range = (rsp_in_flit.dbid >> TRK_W) == '0;
  assign ack_index = rsp_in_flit.dbid[TRK_W-1:0];
  assign ack_expected = ack_in_range && entry_expects_ack[ack_index];
  assign snoop_response = (rsp_in_flit.opcode == RSP_SNP_RESP) ||
      (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED);
  assign unexp_now = (ack_in && !ack_expected && !dbid_is_ack(
      rsp_in_flit.dbid
  )) || (rsp_in_fire && (rsp_in_flit.opcode != RSP_COMP_ACK) && !snoop_response);

  always_comb begin
    comp_ack_here = '0;
    comp_ack_here[ack_index] = ack_in && ack_expected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_ready_q <= 1'b0;
      unexp_valid_q  <= 1'b0;
    end else begin
      rsp_in_ready_q <= 1'b1;
      unexp_valid_q  <= unexp_now;
    end
  end

  always_ff @(posedge clk) begin
    if (unexp_now) begin
      unexp_q.is_dat <= 1'b0;
      unexp_q.src_id <= rsp_in_flit.src_id;
      unexp_q.txn_id <= rsp_in_flit.txn_id;
      unexp_q.opcode <= rsp_in_flit.opcode;
    end
  end

  assign rsp_in_ready        = rsp_in_ready_q;
  // The table reports a CompAck of its range one cycle after it arrived, as
  // the trackers report every other flit, so the two never coincide
  assign trk_csr_unexp_valid = unexp_valid_q || ack_unexp_valid;
  assign trk_csr_unexp       = unexp_valid_q ? unexp_q : ack_unexp;

endmodule
