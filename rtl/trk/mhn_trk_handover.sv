// ============================================================================
// mhn_trk_handover.sv : CompAck claims, hand-over and entry DBIDs
// ============================================================================

module mhn_trk_handover
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input logic     [NUM_TRK-1:0] rsp_sent,
    input logic     [NUM_TRK-1:0] send_accepted,
    input logic     [NUM_TRK-1:0] entry_handover_ready,
    input logic     [NUM_TRK-1:0] entry_stream_ready,
    input cstate_e                entry_grant         [NUM_TRK],
    input node_id_t               entry_src_id        [NUM_TRK],
    input loc_t                   entry_loc           [NUM_TRK],

    // Hazard chains
    input  line_t                  haz_trk_line        [NUM_TRK],
    input  logic     [NUM_TRK-1:0] haz_trk_tail,
    input  trk_idx_t               haz_trk_next        [NUM_TRK],
    input  logic                   haz_ack_append_valid,
    input  ack_idx_t               haz_ack_append_entry,
    input  trk_idx_t               haz_ack_append_trk,
    output line_t                  ack_haz_line        [NUM_ACK],
    output logic     [NUM_ACK-1:0] ack_haz_tail,
    output logic     [NUM_TRK-1:0] ack_haz_woken,

    // Hand-over
    output logic                   handover_valid,
    output trk_idx_t               handover_trk,
    output ack_idx_t               handover_entry,
    output logic     [NUM_TRK-1:0] handover_here,

    // DBIDs of the responses that may claim
    output dbid_t entry_rsp_dbid [NUM_TRK],
    output dbid_t entry_send_dbid[NUM_TRK],

    // CompData streamed from memory
    input  trk_idx_t dat_trk_rid,
    input  logic     dat_trk_rlast,
    input  logic     dat_trk_rbeat_valid,
    output dbid_t    trk_dat_rdbid,

    // CompAck in
    input logic     comp_ack_valid,
    input dbid_t    comp_ack_dbid,
    input node_id_t comp_ack_src_id,
    input txn_id_t  comp_ack_txn_id,

    // Locks and the unexpected-CompAck log
    output trk_lock_t  ack_dir_lock    [NUM_ACK],
    output logic       ack_lock_dropped,
    output logic       ack_unexp_valid,
    output unexp_log_t ack_unexp
);

  logic     ack_offer_valid;
  ack_idx_t ack_offer_entry;
  logic     ack_stream_hit;
  ack_idx_t ack_stream_entry;

  // ==========================================================================
  // Claims and hand-over
  // ==========================================================================

  logic     rsp_claim;
  logic     send_claim;
  logic     stream_claim;
  logic     stream_handover;
  logic     claim_valid;
  trk_idx_t claim_trk;
  trk_idx_t rsp_sent_trk;
  trk_idx_t send_accepted_trk;
  state_t   handover_state;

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

  always_comb begin
    handover_here = '0;
    handover_here[handover_trk] = handover_valid;
  end

  // Trackers do not keep the state they wrote. A UC grant wrote EX of the
  // requester; an SC grant is stored as every coarse group, a superset.
  always_comb begin
    handover_state.fmt     = FMT_COARSE;
    handover_state.sharers = {{(SHR_W - GROUPS) {1'b0}}, {GROUPS{1'b1}}};
    if (entry_grant[handover_trk] == ST_UC) begin
      handover_state = st_ex(entry_src_id[handover_trk][CORE_W-1:0]);
    end
  end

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

  // ==========================================================================
  // Table
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // The directory side of the re-install is not built
  logic               reinstall_valid;
  ack_idx_t           reinstall_entry;
  line_t              reinstall_line;
  loc_t               reinstall_loc;
  state_t             reinstall_state;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Table occupancy is read by the bound monitor
  logic     [ACK_W:0] ack_active;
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
      .trk_ack_handover_line       (haz_trk_line[handover_trk]),
      .trk_ack_handover_loc        (entry_loc[handover_trk]),
      .trk_ack_handover_state      (handover_state),
      .trk_ack_handover_core       (entry_src_id[handover_trk][CORE_W-1:0]),
      .trk_ack_handover_tail       (haz_trk_tail[handover_trk]),
      .trk_ack_handover_next       (haz_trk_next[handover_trk]),
      .haz_ack_append_valid        (haz_ack_append_valid),
      .haz_ack_append_entry        (haz_ack_append_entry),
      .haz_ack_append_trk          (haz_ack_append_trk),
      .comp_ack_valid              (comp_ack_valid),
      .comp_ack_dbid               (comp_ack_dbid),
      .comp_ack_src_id             (comp_ack_src_id),
      .comp_ack_txn_id             (comp_ack_txn_id),
      .ack_haz_woken               (ack_haz_woken),
      .ack_lock_drop               (ack_lock_dropped),
      .ack_dir_lock                (ack_dir_lock),
      .ack_haz_line                (ack_haz_line),
      .ack_haz_tail                (ack_haz_tail),
      .dir_ack_uncorr_valid        (1'b0),
      .dir_ack_uncorr              ('0),
      .ack_dir_reinstall_valid     (reinstall_valid),
      .ack_dir_reinstall_entry     (reinstall_entry),
      .ack_dir_reinstall_line      (reinstall_line),
      .ack_dir_reinstall_loc       (reinstall_loc),
      .ack_dir_reinstall_state     (reinstall_state),
      .dir_ack_reinstall_ready     (1'b0),
      .dir_ack_reinstall_done      (1'b0),
      .dir_ack_reinstall_done_entry('0),
      .dir_ack_reinstall_done_loc  ('0),
      .ack_csr_unexp_valid         (ack_unexp_valid),
      .ack_csr_unexp               (ack_unexp),
      .ack_csr_active              (ack_active)
  );


  // ==========================================================================
  // DBIDs
  // ==========================================================================

  // A Comp takes the offered entry before CompData from the buffer does
  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_dbid
    assign entry_rsp_dbid[index] = (entry_handover_ready[index] && ack_offer_valid &&
                                    !stream_handover) ? ack_dbid(
        ack_offer_entry
    ) : dbid_t'(index);
    assign entry_send_dbid[index] = (entry_handover_ready[index] && ack_offer_valid &&
                                     !stream_handover && !rsp_claim) ?
        ack_dbid(
        ack_offer_entry
    ) : dbid_t'(index);
  end

endmodule
