// ============================================================================
// mhn_trk_ack_own.sv : Proof harness of CompAck entry ownership
// ============================================================================

module mhn_trk_ack_own
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input ack_idx_t handover_pick,
    input logic  offer_trk_ack_claim_valid,
    input trk_idx_t  trk_ack_claim_trk,
    input trk_idx_t  trk_ack_stream_trk,
    input logic  offer_trk_ack_handover_valid,
    input line_t  trk_ack_handover_line,
    input loc_t  trk_ack_handover_loc,
    input state_t  trk_ack_handover_state,
    input core_id_t  trk_ack_handover_core,
    input logic  trk_ack_handover_tail,
    input trk_idx_t  trk_ack_handover_next,
    input logic  trk_ack_handover_lost,
    input logic  haz_ack_append_valid,
    input ack_idx_t  haz_ack_append_entry,
    input trk_idx_t  haz_ack_append_trk,
    input logic  comp_ack_valid,
    input dbid_t  comp_ack_dbid,
    input node_id_t  comp_ack_src_id,
    input txn_id_t  comp_ack_txn_id,
    input logic  purge_valid,
    input set_idx_t  purge_set,
    input core_id_t  purge_core,
    input logic  dir_ack_uncorr_valid,
    input dir_ecc_log_t  dir_ack_uncorr,
    input logic  dir_ack_reinstall_ready,
    input logic  offer_dir_ack_reinstall_done,
    input logic  offer_dir_ack_reinstall_retry,
    input logic  offer_dir_ack_reinstall_kept,
    input logic  offer_dir_ack_reinstall_park,
    input logic  offer_dir_ack_reinstall_wait,
    input binv_idx_t  dir_ack_reinstall_slot,
    input logic  wake_event,
    input logic [NUM_BINV-1:0] cleared_event,
    input logic [NUM_BINV-1:0] cleared_recent,
    input ack_idx_t  dir_ack_reinstall_done_entry,
    input loc_t  dir_ack_reinstall_done_loc
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic  ack_trk_offer_valid;
  ack_idx_t  ack_trk_offer_entry;
  logic  ack_trk_stream_hit;
  ack_idx_t  ack_trk_stream_entry;
  logic [NUM_TRK-1:0] ack_haz_woken;
  logic  ack_lock_drop;
  trk_lock_t  ack_dir_lock [NUM_ACK];
  line_t  ack_haz_line [NUM_ACK];
  logic [NUM_ACK-1:0] ack_haz_tail;
  logic  ack_dir_reinstall_valid;
  ack_idx_t  ack_dir_reinstall_entry;
  line_t  ack_dir_reinstall_line;
  loc_t  ack_dir_reinstall_loc;
  state_t  ack_dir_reinstall_state;
  logic  ack_csr_unexp_valid;
  unexp_log_t  ack_csr_unexp;
  logic [ACK_W:0] ack_csr_active;
  logic     claim_valid;
  logic     handover_valid;
  ack_idx_t handover_entry;
  logic     reinstall_done;
  logic     reinstall_retry;
  logic     reinstall_kept;
  logic     reinstall_park;
  logic     reinstall_wait;

  mhn_trk_ack u_ack (
      .clk  (clk),
      .rst_n(rst_n),
      .trk_ack_claim_valid (claim_valid),
      .trk_ack_claim_trk (trk_ack_claim_trk),
      .trk_ack_stream_trk (trk_ack_stream_trk),
      .trk_ack_handover_valid (handover_valid),
      .trk_ack_handover_entry (handover_entry),
      .trk_ack_handover_line (trk_ack_handover_line),
      .trk_ack_handover_loc (trk_ack_handover_loc),
      .trk_ack_handover_state (trk_ack_handover_state),
      .trk_ack_handover_core (trk_ack_handover_core),
      .trk_ack_handover_tail (trk_ack_handover_tail),
      .trk_ack_handover_next (trk_ack_handover_next),
      .trk_ack_handover_lost (trk_ack_handover_lost),
      .haz_ack_append_valid (haz_ack_append_valid),
      .haz_ack_append_entry (haz_ack_append_entry),
      .haz_ack_append_trk (haz_ack_append_trk),
      .comp_ack_valid (comp_ack_valid),
      .comp_ack_dbid (comp_ack_dbid),
      .comp_ack_src_id (comp_ack_src_id),
      .comp_ack_txn_id (comp_ack_txn_id),
      .purge_valid (purge_valid),
      .purge_set (purge_set),
      .purge_core (purge_core),
      .dir_ack_uncorr_valid (dir_ack_uncorr_valid),
      .dir_ack_uncorr (dir_ack_uncorr),
      .dir_ack_reinstall_ready (dir_ack_reinstall_ready),
      .dir_ack_reinstall_done (reinstall_done),
      .dir_ack_reinstall_retry (reinstall_retry),
      .dir_ack_reinstall_kept (reinstall_kept),
      .dir_ack_reinstall_park (reinstall_park),
      .dir_ack_reinstall_wait (reinstall_wait),
      .dir_ack_reinstall_slot (dir_ack_reinstall_slot),
      .wake_event (wake_event),
      .cleared_event (cleared_event),
      .cleared_recent (cleared_recent),
      .dir_ack_reinstall_done_entry (dir_ack_reinstall_done_entry),
      .dir_ack_reinstall_done_loc (dir_ack_reinstall_done_loc),
      .ack_trk_offer_valid (ack_trk_offer_valid),
      .ack_trk_offer_entry (ack_trk_offer_entry),
      .ack_trk_stream_hit (ack_trk_stream_hit),
      .ack_trk_stream_entry (ack_trk_stream_entry),
      .ack_haz_woken (ack_haz_woken),
      .ack_lock_drop (ack_lock_drop),
      .ack_dir_lock (ack_dir_lock),
      .ack_haz_line (ack_haz_line),
      .ack_haz_tail (ack_haz_tail),
      .ack_dir_reinstall_valid (ack_dir_reinstall_valid),
      .ack_dir_reinstall_entry (ack_dir_reinstall_entry),
      .ack_dir_reinstall_line (ack_dir_reinstall_line),
      .ack_dir_reinstall_loc (ack_dir_reinstall_loc),
      .ack_dir_reinstall_state (ack_dir_reinstall_state),
      .ack_csr_unexp_valid (ack_csr_unexp_valid),
      .ack_csr_unexp (ack_csr_unexp),
      .ack_csr_active (ack_csr_active)

  );

  // ==========================================================================
  // Trackers and directory
  // ==========================================================================

  // A tracker claims only an offered entry and at most one at a time, hands
  // over only the entry it claimed, and the directory answers only a
  // re-install in flight, once. The bound checkers check these in simulation.
  logic claimer_busy;
  logic answer_busy;

  always_comb begin
    claimer_busy = 1'b0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if ((u_ack.status_q[entry] == ACK_CLAIMED) && (u_ack.claimer_q[entry] == trk_ack_claim_trk)) begin
        claimer_busy = 1'b1;
      end
    end
  end

  assign answer_busy    = u_ack.reinstall_busy_q[dir_ack_reinstall_done_entry];
  assign claim_valid    = rst_n && offer_trk_ack_claim_valid && ack_trk_offer_valid && !claimer_busy;
  assign handover_entry = handover_pick;
  assign handover_valid = rst_n && offer_trk_ack_handover_valid &&
      (u_ack.status_q[handover_pick] == ACK_CLAIMED);
  assign reinstall_done  = rst_n && offer_dir_ack_reinstall_done && answer_busy;
  assign reinstall_retry = rst_n && offer_dir_ack_reinstall_retry && answer_busy;
  assign reinstall_park  = rst_n && offer_dir_ack_reinstall_park && answer_busy;
  assign reinstall_wait  = rst_n && offer_dir_ack_reinstall_wait && answer_busy;
  assign reinstall_kept  = rst_n && offer_dir_ack_reinstall_kept && answer_busy;

  always_comb begin
    if (rst_n) begin
      assume ($countones({reinstall_done, reinstall_retry, reinstall_park, reinstall_wait,
                          reinstall_kept}) <= 1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [NUM_ACK-1:0] free;
  logic [NUM_ACK-1:0] free_q;
  logic [NUM_ACK-1:0] claim_q;
  logic [NUM_ACK-1:0] taken_by_claim;
  logic [NUM_ACK-1:0] freed_after_ack;
  logic [NUM_ACK-1:0] finishes_soon;
  logic [NUM_ACK-1:0] watch_left;
  logic [3:0]         finished_run [NUM_ACK];

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      free[entry] = (u_ack.status_q[entry] == ACK_FREE);
      taken_by_claim[entry] = !free_q[entry] || free[entry] || claim_q[entry];
      freed_after_ack[entry] = !u_ack.release_now[entry] ||
          (u_ack.status_q[entry] == ACK_ACKED) ||
          ((u_ack.status_q[entry] == ACK_HELD) && u_ack.ack_hit[entry]);
      finishes_soon[entry] = (32'(finished_run[entry]) <= LOST_WATCH + 1);
      watch_left[entry] = !(u_ack.finished[entry] && u_ack.watch_q[entry]) ||
          ((32'(finished_run[entry]) + 32'(u_ack.watch_count[entry])) <= LOST_WATCH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= '1;
      claim_q <= '0;
      for (int entry = 0; entry < NUM_ACK; entry++) begin
        finished_run[entry] <= '0;
      end
    end else begin
      free_q  <= free;
      claim_q <= u_ack.claim_here;
      for (int entry = 0; entry < NUM_ACK; entry++) begin
        if (!u_ack.finished[entry] || dir_ack_uncorr_valid) begin
          finished_run[entry] <= '0;
        end else if (finished_run[entry] != '1) begin
          finished_run[entry] <= finished_run[entry] + 1'b1;
        end
      end
    end
  end

  // The watch of a finished entry ends within its run, which lets the bound
  // below close by induction. An offered entry is free, an entry leaves FREE only by a claim and is
  // freed only after its CompAck, and one that owes nothing is free within
  // LOST_WATCH + 1 cycles of the last uncorrectable report
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_offer_free : assert (!ack_trk_offer_valid || free[ack_trk_offer_entry]);
      a_taken_by_claim : assert (taken_by_claim == '1);
      a_freed_after_ack : assert (freed_after_ack == '1);
      a_finished_frees : assert (finishes_soon == '1);
      a_watch_left : assert (watch_left == '1);
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_all_held : cover (free == '0);
      c_watched_release : cover (u_ack.release_now[0] && u_ack.watch_q[0]);
    end
  end

endmodule
