// ============================================================================
// mhn_trk_ack_chk.sv : Assertions bound to mhn_trk_ack
// ============================================================================

module mhn_trk_ack_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ack_trk_offer_valid,
    input ack_idx_t                  ack_trk_offer_entry,
    input logic                      trk_ack_claim_valid,
    input trk_idx_t                  trk_ack_claim_trk,
    input trk_idx_t                  claimer_q                   [NUM_ACK],
    input logic                      trk_ack_handover_valid,
    input ack_idx_t                  trk_ack_handover_entry,
    input logic                      trk_ack_handover_tail,
    input logic                      haz_ack_append_valid,
    input ack_idx_t                  haz_ack_append_entry,
    input logic        [NUM_TRK-1:0] ack_haz_woken,
    input logic                      ack_lock_drop,
    input trk_lock_t                 ack_dir_lock                [NUM_ACK],
    input logic        [NUM_ACK-1:0] ack_haz_tail,
    input logic                      ack_dir_reinstall_valid,
    input ack_idx_t                  ack_dir_reinstall_entry,
    input logic                      dir_ack_reinstall_ready,
    input logic                      dir_ack_reinstall_done,
    input ack_idx_t                  dir_ack_reinstall_done_entry,
    input logic                      ack_csr_unexp_valid,
    input logic        [    ACK_W:0] ack_csr_active,
    input ack_status_e               status_q                    [NUM_ACK],
    input logic        [NUM_ACK-1:0] claim_here,
    input logic        [NUM_ACK-1:0] holds_line,
    input logic        [NUM_ACK-1:0] release_now,
    input logic        [NUM_ACK-1:0] reinstall_need_q,
    input logic        [NUM_ACK-1:0] reinstall_busy_q,
    input logic        [NUM_ACK-1:0] tail_q,
    input logic                      dir_ack_uncorr_valid,
    input logic        [NUM_ACK-1:0] watch_needed,
    input logic        [NUM_ACK-1:0] watch_q,
    input logic        [NUM_ACK-1:0] parked_q,
    input logic        [NUM_ACK-1:0] ack_hit,
    input logic        [NUM_ACK-1:0] finished
);

  logic [NUM_ACK-1:0] claimed;
  logic [NUM_ACK-1:0] free;
  logic [NUM_ACK-1:0] locked;

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      free[entry]    = (status_q[entry] == ACK_FREE);
      claimed[entry] = (status_q[entry] == ACK_CLAIMED);
      locked[entry]  = ack_dir_lock[entry].loc.valid;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ack_trk_offer_valid && !ack_dir_reinstall_valid &&
      !ack_csr_unexp_valid && !ack_lock_drop && (ack_haz_woken == '0));

  // ==========================================================================
  // Claim and hand-over
  // ==========================================================================

  a_claim_offered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_ack_claim_valid |-> ack_trk_offer_valid);
  a_offer_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ack_trk_offer_valid |-> free[ack_trk_offer_entry]);
  // A tracker claims at most one entry
  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_claim
    a_claim_once :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        trk_ack_claim_valid && claimed[entry] |-> claimer_q[entry] != trk_ack_claim_trk);
  end
  a_handover_claimed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_ack_handover_valid |-> claimed[trk_ack_handover_entry] ||
      claim_here[trk_ack_handover_entry]);

  // ==========================================================================
  // Chains
  // ==========================================================================

  a_append_at_tail :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      haz_ack_append_valid |-> ack_haz_tail[haz_ack_append_entry] ||
      (trk_ack_handover_valid && trk_ack_handover_tail &&
       (trk_ack_handover_entry == haz_ack_append_entry)));
  a_woken_one_hot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $countones(
      ack_haz_woken
  ) <= $countones(
      release_now & ~tail_q
  ));
  a_release_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (release_now & ~holds_line) == '0);

  // ==========================================================================
  // Locks and re-install
  // ==========================================================================

  a_lock_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (locked & ~holds_line) == '0);
  a_drop_when_unlocked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ack_lock_drop |-> |($past(
      locked
  ) & ~locked));
  a_release_drops :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      |(release_now & locked) |=> ack_lock_drop);
  a_reinstall_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ((reinstall_need_q | reinstall_busy_q) & ~holds_line) == '0);
  a_reinstall_valid_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ack_dir_reinstall_valid && !dir_ack_reinstall_ready |=> ack_dir_reinstall_valid);
  a_reinstall_named :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ack_dir_reinstall_valid |-> reinstall_need_q[ack_dir_reinstall_entry] &&
      !reinstall_busy_q[ack_dir_reinstall_entry]);
  a_reinstall_done_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_ack_reinstall_done |-> reinstall_busy_q[dir_ack_reinstall_done_entry]);

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  a_active_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ack_csr_active <= (ACK_W + 1)'(NUM_ACK));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        ack_trk_offer_valid,
        ack_haz_woken,
        ack_lock_drop,
        ack_haz_tail,
        ack_dir_reinstall_valid,
        ack_csr_unexp_valid,
        ack_csr_active,
        locked
      }
  ));

  // ==========================================================================
  // Watch of a hidden lock
  // ==========================================================================

  // Cycles in a row that each entry has watched a hidden lock
  int watch_run[NUM_ACK];

  always_ff @(posedge clk or negedge rst_n) begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!rst_n || !watch_q[entry]) begin
        watch_run[entry] <= 0;
      end else begin
        watch_run[entry] <= watch_run[entry] + 1;
      end
    end
  end

  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_watch
    a_watch_hides_lock :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        watch_q[entry] |-> !ack_dir_lock[entry].loc.valid);
    a_watch_before_release :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        release_now[entry] && watch_needed[entry] |-> watch_q[entry]);
    a_watch_length :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        release_now[entry] && watch_q[entry] |-> watch_run[entry] >= LOST_WATCH - 1);
    a_watch_no_release_on_pulse :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        watch_q[entry] && dir_ack_uncorr_valid |-> !release_now[entry]);
  end

  // A parked re-install has nothing in the directory, and a new loss alone
  // sends it before its wake event
  a_parked_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (parked_q & reinstall_busy_q) == '0);

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // An entry leaves FREE only by a claim and is freed only after its
  // CompAck, so with the offer of free entries above no entry has two owners
  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_owner
    a_taken_by_claim :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        free[entry] ##1 !free[entry] |-> $past(claim_here[entry]));
    a_freed_after_ack :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        release_now[entry] |-> (status_q[entry] == ACK_ACKED) ||
        ((status_q[entry] == ACK_HELD) && ack_hit[entry]));
  end

  // No entry is lost: one that has its CompAck and owes nothing is free
  // within LOST_WATCH + 1 cycles of the last uncorrectable report
  int finished_run[NUM_ACK];

  always_ff @(posedge clk or negedge rst_n) begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!rst_n || !finished[entry] || dir_ack_uncorr_valid) begin
        finished_run[entry] <= 0;
      end else begin
        finished_run[entry] <= finished_run[entry] + 1;
      end
    end
  end

  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_not_lost
    a_finished_frees :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        finished_run[entry] <= LOST_WATCH + 1);
  end

endmodule

bind mhn_trk_ack mhn_trk_ack_chk u_mhn_trk_ack_chk (.*);
