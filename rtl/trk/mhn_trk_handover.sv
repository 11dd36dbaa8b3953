// ============================================================================
// mhn_trk_handover.sv : Hand-over to the CompAck table
// ============================================================================

module mhn_trk_handover
  import mhn_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Streamed CompData
    input logic     dat_trk_rbeat_valid,
    input logic     dat_trk_rlast,
    input trk_idx_t dat_trk_rid,

    // Trackers
    input logic     [NUM_TRK-1:0] rsp_sent,
    input logic     [NUM_TRK-1:0] send_accepted,
    input logic     [NUM_TRK-1:0] entry_handover_ready,
    input logic     [NUM_TRK-1:0] entry_stream_ready,
    input line_t                  haz_trk_line        [NUM_TRK],
    input loc_t                   entry_loc           [NUM_TRK],
    input state_t                 entry_state         [NUM_TRK],
    // verilator lint_off UNUSEDSIGNAL
    // Only the core bits of a requester go to the table
    input node_id_t               entry_src_id        [NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NUM_TRK-1:0] haz_trk_tail,
    input trk_idx_t               haz_trk_next        [NUM_TRK],
    input logic     [NUM_TRK-1:0] entry_reinstall_owed,

    // Hand-over
    output logic                   handover_valid,
    output trk_idx_t               handover_trk,
    output ack_idx_t               handover_entry,
    output logic     [NUM_TRK-1:0] handover_here,
    output logic     [NUM_TRK-1:0] stream_claim_here,

    // DBIDs of the responses
    output dbid_t entry_rsp_dbid [NUM_TRK],
    output dbid_t entry_send_dbid[NUM_TRK],
    output dbid_t trk_dat_rdbid,

    // Hazard chains
    input  logic                   haz_ack_append_valid,
    input  ack_idx_t               haz_ack_append_entry,
    input  trk_idx_t               haz_ack_append_trk,
    output logic     [NUM_TRK-1:0] ack_haz_woken,
    output line_t                  ack_haz_line        [NUM_ACK],
    output logic     [NUM_ACK-1:0] ack_haz_tail,

    // CompAck in
    input logic     ack_in,
    input dbid_t    ack_in_dbid,
    input node_id_t ack_in_src_id,
    input txn_id_t  ack_in_txn_id,

    // Directory
    output logic                        ack_lock_dropped,
    output logic                        ack_lock_moved,
    output trk_lock_t                   ack_dir_lock      [NUM_ACK],
    input  logic                        dir_trk_lost_valid,
    input  dir_ecc_log_t                dir_trk_lost,
    output logic                        reinstall_valid,
    output ack_idx_t                    reinstall_entry,
    output line_t                       reinstall_line,
    output state_t                      reinstall_state,
    input  logic                        reinstall_ready,
    input  logic                        dir_trk_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the answer fields of a re-install are read
    input  dir_trk_rsp_t                dir_trk_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        wake_event,
    input  logic                        purge_valid,
    input  set_idx_t                    purge_set,
    input  core_id_t                    purge_core,
    input  logic         [NUM_BINV-1:0] cleared_event,
    input  logic         [NUM_BINV-1:0] cleared_recent,

    // Registers
    output logic                 ack_unexp_valid,
    output unexp_log_t           ack_unexp,
    output logic       [ACK_W:0] ack_active
);

  logic     ack_offer_valid;
  ack_idx_t ack_offer_entry;
  logic     ack_stream_hit;
  ack_idx_t ack_stream_entry;
  logic     claim_valid;
  trk_idx_t claim_trk;
  // verilator lint_off UNUSEDSIGNAL
  // The directory finds the lost location from the line
  loc_t     reinstall_loc;
  // verilator lint_on UNUSEDSIGNAL
  logic     ack_answer;
  loc_t     ack_answer_loc;
  logic     ack_reinstall_done;
  logic     ack_reinstall_retry;
  logic     ack_reinstall_park;
  logic     ack_reinstall_wait;

  // ==========================================================================
  // Claim and hand-over
  // ==========================================================================

  // What a tracker gives its CompAck entry at the hand-over. The entry keeps
  // the state that the lookup wrote, for a re-install.
  typedef struct packed {
    line_t    line;
    loc_t     loc;
    state_t   state;
    core_id_t core;
    logic     tail;
    trk_idx_t next;
    logic     lost;
  } handover_t;

  logic                    rsp_claim;
  logic                    send_claim;
  logic                    stream_claim;
  logic                    stream_handover;
  trk_idx_t                rsp_sent_trk;
  trk_idx_t                send_accepted_trk;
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

  assign stream_claim_here = {NUM_TRK{stream_claim}} & rid_here;

  assign handover_here = ({NUM_TRK{rsp_claim}} & rsp_sent) |
      ({NUM_TRK{send_claim}} & send_accepted) | ({NUM_TRK{stream_handover}} & rid_here);

  assign rid_fields = '{
          line: haz_trk_line[dat_trk_rid],
          loc: entry_loc[dat_trk_rid],
          state: entry_state[dat_trk_rid],
          core: entry_src_id[dat_trk_rid][CORE_W-1:0],
          tail: haz_trk_tail[dat_trk_rid],
          next: haz_trk_next[dat_trk_rid],
          lost: entry_reinstall_owed[dat_trk_rid]
      };
  assign rsp_fields = '{
          line: haz_trk_line[rsp_sent_trk],
          loc: entry_loc[rsp_sent_trk],
          state: entry_state[rsp_sent_trk],
          core: entry_src_id[rsp_sent_trk][CORE_W-1:0],
          tail: haz_trk_tail[rsp_sent_trk],
          next: haz_trk_next[rsp_sent_trk],
          lost: entry_reinstall_owed[rsp_sent_trk]
      };
  assign send_fields = '{
          line: haz_trk_line[send_accepted_trk],
          loc: entry_loc[send_accepted_trk],
          state: entry_state[send_accepted_trk],
          core: entry_src_id[send_accepted_trk][CORE_W-1:0],
          tail: haz_trk_tail[send_accepted_trk],
          next: haz_trk_next[send_accepted_trk],
          lost: entry_reinstall_owed[send_accepted_trk]
      };
  assign handover_fields = rsp_claim ? rsp_fields : (send_claim ? send_fields : rid_fields);

  // A Comp takes the offered entry, and CompData from the buffer does unless a Comp does
  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_dbid
    assign entry_rsp_dbid[index] =
        (entry_handover_ready[index] && ack_offer_valid && !stream_handover) ?
        ack_dbid(
        ack_offer_entry
    ) : dbid_t'(index);
    assign entry_send_dbid[index] =
        (entry_handover_ready[index] && ack_offer_valid && !stream_handover && !rsp_claim) ?
        ack_dbid(
        ack_offer_entry
    ) : dbid_t'(index);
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
  // CompAck table
  // ==========================================================================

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
      .trk_ack_handover_lost       (handover_fields.lost),
      .haz_ack_append_valid        (haz_ack_append_valid),
      .haz_ack_append_entry        (haz_ack_append_entry),
      .haz_ack_append_trk          (haz_ack_append_trk),
      .comp_ack_valid              (ack_in),
      .comp_ack_dbid               (ack_in_dbid),
      .comp_ack_src_id             (ack_in_src_id),
      .comp_ack_txn_id             (ack_in_txn_id),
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
      .dir_ack_reinstall_kept      (ack_reinstall_retry),
      .dir_ack_reinstall_park      (ack_reinstall_park),
      .dir_ack_reinstall_wait      (ack_reinstall_wait),
      .dir_ack_reinstall_slot      (dir_trk_rsp.slot),
      .wake_event                  (wake_event),
      .purge_valid                 (purge_valid),
      .purge_set                   (purge_set),
      .purge_core                  (purge_core),
      .cleared_event               (cleared_event),
      .cleared_recent              (cleared_recent),
      .dir_ack_reinstall_done_entry(ack_idx_t'(dir_trk_rsp.trk)),
      .dir_ack_reinstall_done_loc  (dir_trk_rsp.loc),
      .ack_csr_unexp_valid         (ack_unexp_valid),
      .ack_csr_unexp               (ack_unexp),
      .ack_csr_active              (ack_active)
  );

  // Answers to a re-install of a CompAck entry. PARK without a back-invalidation
  // waits for a wake event and WAIT for the CLEARED of its slot. A PARK that
  // started one waits for the CLEARED that names the entry as owner, which
  // sends it again at once.
  assign ack_answer = dir_trk_rsp_valid && dir_trk_rsp.client_ack;

  // A re-install DONE that moves an entry's lock frees the lost way, so it
  // wakes parked trackers as a tracker's moved lock does
  assign ack_answer_loc = ack_dir_lock[ack_idx_t'(dir_trk_rsp.trk)].loc;
  assign ack_lock_moved = ack_answer && (dir_trk_rsp.result == DIR_RES_DONE) &&
      ack_answer_loc.valid && (dir_trk_rsp.loc != ack_answer_loc);
  assign ack_reinstall_done = ack_answer && (dir_trk_rsp.result == DIR_RES_DONE);
  assign ack_reinstall_retry = ack_answer &&
      (((dir_trk_rsp.result == DIR_RES_CLEARED) && dir_trk_rsp.owner_valid) ||
       (dir_trk_rsp.result == DIR_RES_REPLAY));
  assign ack_reinstall_park = ack_answer && (dir_trk_rsp.result == DIR_RES_PARK) &&
      !dir_trk_rsp.binv_owner;
  assign ack_reinstall_wait = ack_answer && (dir_trk_rsp.result == DIR_RES_WAIT);

endmodule
