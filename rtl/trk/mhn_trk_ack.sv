// ============================================================================
// mhn_trk_ack.sv : CompAck table of the trackers
// ============================================================================

module mhn_trk_ack
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Claim
    output logic     ack_trk_offer_valid,
    output ack_idx_t ack_trk_offer_entry,
    input  logic     trk_ack_claim_valid,
    input  trk_idx_t trk_ack_claim_trk,

    // Entry claimed by a tracker whose CompData streams from memory
    input  trk_idx_t trk_ack_stream_trk,
    output logic     ack_trk_stream_hit,
    output ack_idx_t ack_trk_stream_entry,

    // Hand-over at the last flit
    input logic     trk_ack_handover_valid,
    input ack_idx_t trk_ack_handover_entry,
    input line_t    trk_ack_handover_line,
    input loc_t     trk_ack_handover_loc,
    input state_t   trk_ack_handover_state,
    input core_id_t trk_ack_handover_core,
    input logic     trk_ack_handover_tail,
    input trk_idx_t trk_ack_handover_next,
    input logic     trk_ack_handover_lost,

    // Chain append
    input logic     haz_ack_append_valid,
    input ack_idx_t haz_ack_append_entry,
    input trk_idx_t haz_ack_append_trk,

    // CompAck in
    input logic     comp_ack_valid,
    input dbid_t    comp_ack_dbid,
    input node_id_t comp_ack_src_id,
    input txn_id_t  comp_ack_txn_id,

    // Purge operation accepted at the directory port
    input logic     purge_valid,
    input set_idx_t purge_set,
    input core_id_t purge_core,

    // Release
    output logic [NUM_TRK-1:0] ack_haz_woken,
    output logic               ack_lock_drop,

    // Locks and hazard search
    output trk_lock_t               ack_dir_lock[NUM_ACK],
    output line_t                   ack_haz_line[NUM_ACK],
    output logic      [NUM_ACK-1:0] ack_haz_tail,

    // Re-install of a line whose locked way went uncorrectable
    input  logic         dir_ack_uncorr_valid,
    input  dir_ecc_log_t dir_ack_uncorr,
    output logic         ack_dir_reinstall_valid,
    output ack_idx_t     ack_dir_reinstall_entry,
    output line_t        ack_dir_reinstall_line,
    output loc_t         ack_dir_reinstall_loc,
    output state_t       ack_dir_reinstall_state,
    input  logic         dir_ack_reinstall_ready,
    input  logic         dir_ack_reinstall_done,
    input  logic         dir_ack_reinstall_retry,
    input  logic         dir_ack_reinstall_kept,
    input  logic         dir_ack_reinstall_park,
    input  logic         dir_ack_reinstall_wait,
    input  binv_idx_t    dir_ack_reinstall_slot,

    // Wake events, registered, and the CLEARED slots of the last cycles
    input logic                    wake_event,
    input logic     [NUM_BINV-1:0] cleared_event,
    input logic     [NUM_BINV-1:0] cleared_recent,
    input ack_idx_t                dir_ack_reinstall_done_entry,
    input loc_t                    dir_ack_reinstall_done_loc,

    // Registers
    output logic                 ack_csr_unexp_valid,
    output unexp_log_t           ack_csr_unexp,
    output logic       [ACK_W:0] ack_csr_active
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Location index bits, after the valid and victim flags
  localparam int LocIndexW = $bits(loc_t) - 2;

  ack_status_e                 status_q         [NUM_ACK];
  ack_status_e                 status_next      [NUM_ACK];
  logic        [  NUM_ACK-1:0] reinstall_need_q;
  logic        [  NUM_ACK-1:0] reinstall_busy_q;
  logic        [  NUM_ACK-1:0] tail_q;
  trk_idx_t                    next_q           [NUM_ACK];
  trk_idx_t                    claimer_q        [NUM_ACK];
  logic        [  NUM_ACK-1:0] lock_q;
  logic        [  NUM_ACK-1:0] lock_next;
  logic        [  NUM_ACK-1:0] in_vic_q;
  logic        [LocIndexW-1:0] index_q          [NUM_ACK];
  loc_t                        loc_q            [NUM_ACK];
  line_t                       line_q           [NUM_ACK];
  state_t                      state_q          [NUM_ACK];
  core_id_t                    core_q           [NUM_ACK];

  // Per-entry events of this cycle
  logic        [  NUM_ACK-1:0] claim_here;
  logic        [  NUM_ACK-1:0] handover_here;
  logic        [  NUM_ACK-1:0] append_here;
  logic        [  NUM_ACK-1:0] ack_hit;
  logic        [  NUM_ACK-1:0] uncorr_hit;
  logic        [  NUM_ACK-1:0] reinstall_sent;
  logic        [  NUM_ACK-1:0] reinstall_back;
  logic        [  NUM_ACK-1:0] reinstall_again;
  logic        [  NUM_ACK-1:0] release_now;
  logic        [  NUM_ACK-1:0] holds_line;

  // ==========================================================================
  // CompAck input register
  // ==========================================================================

  // The CompAck is registered before it is matched, because it comes straight
  // from a mesh port and its match feeds the successor wake-up.
  logic                        ack_in_valid_q;
  ack_idx_t                    ack_in_entry_q;
  node_id_t                    ack_in_src_id_q;
  txn_id_t                     ack_in_txn_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_in_valid_q <= 1'b0;
    end else begin
      ack_in_valid_q <= comp_ack_valid && dbid_is_ack(comp_ack_dbid);
    end
  end

  always_ff @(posedge clk) begin
    if (comp_ack_valid) begin
      ack_in_entry_q  <= dbid_ack_entry(comp_ack_dbid);
      ack_in_src_id_q <= comp_ack_src_id;
      ack_in_txn_id_q <= comp_ack_txn_id;
    end
  end

  // ==========================================================================
  // Entry events
  // ==========================================================================

  logic [NUM_ACK-1:0] reinstall_kept;

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      holds_line[entry] = (status_q[entry] == ACK_HELD) || (status_q[entry] == ACK_ACKED);
      claim_here[entry] = trk_ack_claim_valid && ack_trk_offer_valid &&
          (ack_trk_offer_entry == ack_idx_t'(entry));
      handover_here[entry] = trk_ack_handover_valid && (trk_ack_handover_entry == ack_idx_t'(entry));
      append_here[entry] = haz_ack_append_valid && (haz_ack_append_entry == ack_idx_t'(entry));

      // Only the core that was sent the response may acknowledge it
      ack_hit[entry] = ack_in_valid_q && (ack_in_entry_q == ack_idx_t'(entry)) &&
          (status_q[entry] == ACK_HELD) && (ack_in_src_id_q == {1'b0, core_q[entry]});

      reinstall_back[entry] = dir_ack_reinstall_done &&
          (dir_ack_reinstall_done_entry == ack_idx_t'(entry));
      reinstall_again[entry] = dir_ack_reinstall_retry &&
          (dir_ack_reinstall_done_entry == ack_idx_t'(entry));
      // The CLEARED of a back-invalidation that the re-install started keeps
      // the freed location for the entry, which locks it as a tracker does
      reinstall_kept[entry] = dir_ack_reinstall_kept &&
          (dir_ack_reinstall_done_entry == ack_idx_t'(entry));
    end
  end

  // A re-install answered PARK waits for a wake event, and one answered WAIT
  // for the CLEARED of its slot, as a tracker does. An event after the
  // re-install was accepted may have come too late for the decision, so it
  // sends again at once.
  logic      [NUM_ACK-1:0] park_here;
  logic      [NUM_ACK-1:0] wait_here;
  logic      [NUM_ACK-1:0] parked_q;
  logic      [NUM_ACK-1:0] on_slot_q;
  binv_idx_t               park_slot  [NUM_ACK];
  logic      [NUM_ACK-1:0] woken;
  logic      [NUM_ACK-1:0] park_over;
  logic      [NUM_ACK-1:0] park_now;

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      park_here[entry] = dir_ack_reinstall_park &&
          (dir_ack_reinstall_done_entry == ack_idx_t'(entry));
      wait_here[entry] = dir_ack_reinstall_wait &&
          (dir_ack_reinstall_done_entry == ack_idx_t'(entry));
      park_now[entry] = (park_here[entry] && !woken[entry] && !wake_event) ||
          (wait_here[entry] && !cleared_recent[dir_ack_reinstall_slot] &&
           !cleared_event[dir_ack_reinstall_slot]);
      park_over[entry] = (park_here[entry] || wait_here[entry]) && !park_now[entry];
      if (parked_q[entry]) begin
        park_over[entry] = on_slot_q[entry] ? cleared_event[park_slot[entry]] : wake_event;
      end
    end
  end

  // Uncorrectable way: an entry matches on its stored location or on the one
  // handed over in this cycle
  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      uncorr_hit[entry] = 1'b0;
      if (dir_ack_uncorr_valid) begin
        if (handover_here[entry]) begin
          uncorr_hit[entry] = trk_ack_handover_loc.valid && !trk_ack_handover_loc.in_vic &&
              (WAY_W'(trk_ack_handover_loc.index) == dir_ack_uncorr.way) &&
              (line_set(trk_ack_handover_line) == dir_ack_uncorr.set);
        end else if (holds_line[entry]) begin
          uncorr_hit[entry] = loc_q[entry].valid && !loc_q[entry].in_vic &&
              (WAY_W'(loc_q[entry].index) == dir_ack_uncorr.way) &&
              (line_set(line_q[entry]) == dir_ack_uncorr.set);
        end
      end
    end
  end

  localparam int SlotCountW = (BINV_W > LOST_WATCH_W) ? BINV_W : LOST_WATCH_W;

  logic [     NUM_ACK-1:0] finished;
  logic [     NUM_ACK-1:0] watch_needed;
  logic [     NUM_ACK-1:0] watching;
  logic [     NUM_ACK-1:0] watch_q;
  logic [  SlotCountW-1:0] slot_count_q [NUM_ACK];
  logic [LOST_WATCH_W-1:0] watch_count  [NUM_ACK];

  // An entry is finished once it has its CompAck and no re-install is owed or
  // in flight. A way found uncorrectable in the same cycle holds it back. A
  // finished entry with a main-array lock hides the lock and keeps its line
  // and chain for LOST_WATCH cycles, and for as long as lost pulses follow,
  // because a row read while the lock was visible can still report it.
  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      finished[entry] = (ack_hit[entry] || (status_q[entry] == ACK_ACKED)) &&
          !reinstall_need_q[entry] && !uncorr_hit[entry] && !parked_q[entry] &&
          (!reinstall_busy_q[entry] || reinstall_back[entry]);
      watch_needed[entry] = lock_q[entry] && !in_vic_q[entry] && !reinstall_back[entry];
      release_now[entry] = finished[entry] && (!watch_needed[entry] ||
          (watch_q[entry] && (watch_count[entry] == '0) && !dir_ack_uncorr_valid));
      watching[entry] = finished[entry] && !release_now[entry] && watch_needed[entry];
    end
  end

  // One register holds the woken flag in bit 0 while a re-install is in
  // flight, the slot while it is parked, and the watch count while a finished
  // entry hides its lock. The three spans never overlap.
  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_slot_count
    assign watch_count[entry] = LOST_WATCH_W'(slot_count_q[entry]);
    assign park_slot[entry]   = binv_idx_t'(slot_count_q[entry]);
    assign woken[entry]       = slot_count_q[entry][0];
  end

  // ==========================================================================
  // Re-install requests
  // ==========================================================================

  ack_idx_t reinstall_pick;
  logic     reinstall_any;

  always_comb begin
    reinstall_any  = 1'b0;
    reinstall_pick = '0;
    for (int entry = NUM_ACK - 1; entry >= 0; entry--) begin
      if (reinstall_need_q[entry] && !reinstall_busy_q[entry]) begin
        reinstall_any  = 1'b1;
        reinstall_pick = ack_idx_t'(entry);
      end
    end
  end

  assign ack_dir_reinstall_valid = reinstall_any;
  assign ack_dir_reinstall_entry = reinstall_pick;
  assign ack_dir_reinstall_line  = line_q[reinstall_pick];
  assign ack_dir_reinstall_loc   = loc_q[reinstall_pick];
  assign ack_dir_reinstall_state = state_q[reinstall_pick];

  always_comb begin
    reinstall_sent = '0;
    reinstall_sent[reinstall_pick] = reinstall_any && dir_ack_reinstall_ready;
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      status_next[entry] = status_q[entry];
      if (claim_here[entry]) begin
        status_next[entry] = ACK_CLAIMED;
      end
      if (handover_here[entry]) begin
        status_next[entry] = ACK_HELD;
      end
      if (ack_hit[entry]) begin
        status_next[entry] = ACK_ACKED;
      end
      if (release_now[entry]) begin
        status_next[entry] = ACK_FREE;
      end
    end
  end

  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_q[entry]         <= ACK_FREE;
        reinstall_need_q[entry] <= 1'b0;
        reinstall_busy_q[entry] <= 1'b0;
        tail_q[entry]           <= 1'b0;
        next_q[entry]           <= '0;
        lock_q[entry]           <= 1'b0;
        parked_q[entry]         <= 1'b0;
        watch_q[entry]          <= 1'b0;
        slot_count_q[entry]     <= '0;
      end else begin
        status_q[entry] <= status_next[entry];

        // Chain position, then arrivals behind it
        if (handover_here[entry]) begin
          tail_q[entry] <= trk_ack_handover_tail;
          next_q[entry] <= trk_ack_handover_next;
        end
        if (append_here[entry]) begin
          tail_q[entry] <= 1'b0;
          next_q[entry] <= haz_ack_append_trk;
        end

        // Re-install
        if (reinstall_sent[entry]) begin
          reinstall_need_q[entry] <= 1'b0;
          reinstall_busy_q[entry] <= 1'b1;
        end
        if (reinstall_back[entry]) begin
          reinstall_busy_q[entry] <= 1'b0;
        end
        if (reinstall_again[entry]) begin
          reinstall_busy_q[entry] <= 1'b0;
          reinstall_need_q[entry] <= 1'b1;
        end
        if (park_here[entry] || wait_here[entry]) begin
          reinstall_busy_q[entry] <= 1'b0;
        end
        if (park_now[entry]) begin
          parked_q[entry] <= 1'b1;
        end
        // A re-install sent in this cycle, after a loss while parked, takes
        // the place of the one the wake event would send
        if (park_over[entry] && !reinstall_sent[entry]) begin
          reinstall_need_q[entry] <= 1'b1;
        end
        if (park_over[entry] || reinstall_sent[entry]) begin
          parked_q[entry] <= 1'b0;
        end
        if (uncorr_hit[entry] || (handover_here[entry] && trk_ack_handover_lost)) begin
          reinstall_need_q[entry] <= 1'b1;
        end

        lock_q[entry] <= lock_next[entry];

        // Woken flag, slot of a parked re-install, or watch of a hidden lock
        watch_q[entry] <= watching[entry];
        if (park_here[entry] || wait_here[entry]) begin
          slot_count_q[entry] <= SlotCountW'(dir_ack_reinstall_slot);
        end else if (reinstall_sent[entry]) begin
          slot_count_q[entry] <= '0;
        end else if (reinstall_busy_q[entry] && wake_event) begin
          slot_count_q[entry] <= SlotCountW'(1);
        end else if (watching[entry] && !watch_q[entry]) begin
          slot_count_q[entry] <= SlotCountW'(LOST_WATCH - 1);
        end else if (watching[entry] && (watch_count[entry] != '0)) begin
          slot_count_q[entry] <= slot_count_q[entry] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (claim_here[entry]) begin
        claimer_q[entry] <= trk_ack_claim_trk;
      end
      if (park_here[entry] || wait_here[entry]) begin
        on_slot_q[entry] <= wait_here[entry];
      end
      // The state kept for a re-install loses a core that a purge of the set
      // removes, also in the hand-over cycle
      if (purge_valid && holds_line[entry] && (line_set(line_q[entry]) == purge_set)) begin
        state_q[entry] <= shr_remove(state_q[entry], purge_core);
      end
      if (handover_here[entry]) begin
        line_q[entry] <= trk_ack_handover_line;
        state_q[entry] <= (purge_valid && (line_set(
            trk_ack_handover_line
        ) == purge_set)) ? shr_remove(
            trk_ack_handover_state, purge_core
        ) : trk_ack_handover_state;
        core_q[entry] <= trk_ack_handover_core;
        in_vic_q[entry] <= trk_ack_handover_loc.in_vic;
        index_q[entry] <= trk_ack_handover_loc.index;
      end
      if (reinstall_back[entry] || reinstall_kept[entry]) begin
        in_vic_q[entry] <= dir_ack_reinstall_done_loc.in_vic;
        index_q[entry]  <= dir_ack_reinstall_done_loc.index;
      end
    end

    assign loc_q[entry].valid  = lock_q[entry];
    assign loc_q[entry].in_vic = in_vic_q[entry];
    assign loc_q[entry].index  = index_q[entry];
  end

  // ==========================================================================
  // Claimed entry of a streaming tracker
  // ==========================================================================

  // The second beat of a streamed CompData must carry the DBID of the first,
  // so the tracker finds the entry it claimed by its own index
  always_comb begin
    ack_trk_stream_hit   = 1'b0;
    ack_trk_stream_entry = '0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if ((status_q[entry] == ACK_CLAIMED) && (claimer_q[entry] == trk_ack_stream_trk)) begin
        ack_trk_stream_hit   = 1'b1;
        ack_trk_stream_entry = ack_idx_t'(entry);
      end
    end
  end

  // ==========================================================================
  // Offer of a free entry
  // ==========================================================================

  // The lowest entry that is free after this cycle is offered from a register,
  // so a claim never waits on the search.
  logic     offer_valid_next;
  ack_idx_t offer_entry_next;
  logic     offer_valid_q;
  ack_idx_t offer_entry_q;

  always_comb begin
    offer_valid_next = 1'b0;
    offer_entry_next = '0;
    for (int entry = NUM_ACK - 1; entry >= 0; entry--) begin
      if (status_next[entry] == ACK_FREE) begin
        offer_valid_next = 1'b1;
        offer_entry_next = ack_idx_t'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_entry_q <= '0;
    end else begin
      offer_valid_q <= offer_valid_next;
      offer_entry_q <= offer_entry_next;
    end
  end

  assign ack_trk_offer_valid = offer_valid_q;
  assign ack_trk_offer_entry = offer_entry_q;

  // ==========================================================================
  // Release, locks and hazard search
  // ==========================================================================

  always_comb begin
    ack_haz_woken = '0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (release_now[entry] && !tail_q[entry]) begin
        ack_haz_woken[next_q[entry]] = 1'b1;
      end
    end
  end

  // A tail that leaves in this cycle takes no arrival, which then becomes head
  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      ack_haz_tail[entry] = holds_line[entry] && tail_q[entry] && !release_now[entry];
    end
  end

  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : gen_lock
    assign ack_dir_lock[entry].loc.valid  = loc_q[entry].valid && !watch_q[entry];
    assign ack_dir_lock[entry].loc.in_vic = loc_q[entry].in_vic;
    assign ack_dir_lock[entry].loc.index  = loc_q[entry].index;
    assign ack_dir_lock[entry].set        = line_set(line_q[entry]);
    assign ack_haz_line[entry]            = line_q[entry];
  end

  // A lock that goes away or is hidden is a wake event for parked trackers
  logic               lock_drop_q;
  logic [NUM_ACK-1:0] watch_next;

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      watch_next[entry] = finished[entry] && !release_now[entry] && watch_needed[entry];
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      lock_next[entry] = lock_q[entry];
      if (handover_here[entry]) begin
        lock_next[entry] = trk_ack_handover_loc.valid;
      end
      if (reinstall_back[entry] || reinstall_kept[entry]) begin
        lock_next[entry] = dir_ack_reinstall_done_loc.valid;
      end
      if (release_now[entry]) begin
        lock_next[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_drop_q <= 1'b0;
    end else begin
      lock_drop_q <= |(lock_q & ~watch_q & ~(lock_next & ~watch_next));
    end
  end

  assign ack_lock_drop = lock_drop_q;

  // ==========================================================================
  // Unexpected CompAck and occupancy
  // ==========================================================================

  assign ack_csr_unexp_valid = ack_in_valid_q && !(|ack_hit);
  assign ack_csr_unexp.is_dat = 1'b0;
  assign ack_csr_unexp.src_id = ack_in_src_id_q;
  assign ack_csr_unexp.txn_id = ack_in_txn_id_q;
  assign ack_csr_unexp.opcode = RSP_COMP_ACK;

  logic [ACK_W:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      busy_count = busy_count + (ACK_W + 1)'(status_q[entry] != ACK_FREE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_csr_active <= '0;
    end else begin
      ack_csr_active <= busy_count;
    end
  end

endmodule
