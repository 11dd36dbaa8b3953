// ============================================================================
// tb_mhn_trk_ack.sv : Reference-model test of the CompAck table
// ============================================================================

module tb_mhn_trk_ack;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int NumLines = 24;
  localparam int RandomCycles = 40000;
  localparam int ResetCycle = 17000;
  localparam int KnobPeriod = 800;
  localparam int EntryAgeLimit = 6000;
  localparam int CycleLimit = 60000;
  localparam int EntryNode = 1000;
  localparam int NoClaim = -1;
  localparam int Fallback = -2;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                        clk;
  logic                        rst_n;
  logic                        offer_valid;
  ack_idx_t                    offer_entry;
  logic                        claim_valid;
  trk_idx_t                    claim_trk;
  trk_idx_t                    stream_trk;
  logic                        stream_hit;
  ack_idx_t                    stream_entry;
  logic                        handover_valid;
  ack_idx_t                    handover_entry;
  line_t                       handover_line;
  loc_t                        handover_loc;
  state_t                      handover_state;
  core_id_t                    handover_core;
  logic                        handover_tail;
  trk_idx_t                    handover_next;
  logic                        handover_lost;
  logic                        append_valid;
  ack_idx_t                    append_entry;
  trk_idx_t                    append_trk;
  logic                        comp_ack_valid;
  dbid_t                       comp_ack_dbid;
  node_id_t                    comp_ack_src_id;
  txn_id_t                     comp_ack_txn_id;
  logic         [ NUM_TRK-1:0] woken;
  logic                        lock_drop;
  trk_lock_t                   lock_out             [NUM_ACK];
  line_t                       line_out             [NUM_ACK];
  logic         [ NUM_ACK-1:0] tail_out;
  logic                        uncorr_valid;
  dir_ecc_log_t                uncorr;
  logic                        reinstall_valid;
  ack_idx_t                    reinstall_entry;
  line_t                       reinstall_line;
  loc_t                        reinstall_loc;
  state_t                      reinstall_state;
  logic                        reinstall_ready;
  logic                        reinstall_done;
  logic                        reinstall_retry;
  logic                        reinstall_park;
  logic                        reinstall_wait;
  binv_idx_t                   reinstall_slot;
  logic                        wake_event;
  logic                        purge_valid;
  set_idx_t                    purge_set;
  core_id_t                    purge_core;
  logic         [NUM_BINV-1:0] cleared_event;
  logic         [NUM_BINV-1:0] cleared_recent;
  ack_idx_t                    reinstall_done_entry;
  loc_t                        reinstall_done_loc;
  logic                        unexp_valid;
  unexp_log_t                  unexp;
  logic         [     ACK_W:0] active;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mhn_trk_ack u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .ack_trk_offer_valid         (offer_valid),
      .ack_trk_offer_entry         (offer_entry),
      .trk_ack_claim_valid         (claim_valid),
      .trk_ack_claim_trk           (claim_trk),
      .trk_ack_stream_trk          (stream_trk),
      .ack_trk_stream_hit          (stream_hit),
      .ack_trk_stream_entry        (stream_entry),
      .trk_ack_handover_valid      (handover_valid),
      .trk_ack_handover_entry      (handover_entry),
      .trk_ack_handover_line       (handover_line),
      .trk_ack_handover_loc        (handover_loc),
      .trk_ack_handover_state      (handover_state),
      .trk_ack_handover_core       (handover_core),
      .trk_ack_handover_tail       (handover_tail),
      .trk_ack_handover_next       (handover_next),
      .trk_ack_handover_lost       (handover_lost),
      .haz_ack_append_valid        (append_valid),
      .haz_ack_append_entry        (append_entry),
      .haz_ack_append_trk          (append_trk),
      .comp_ack_valid              (comp_ack_valid),
      .comp_ack_dbid               (comp_ack_dbid),
      .comp_ack_src_id             (comp_ack_src_id),
      .comp_ack_txn_id             (comp_ack_txn_id),
      .ack_haz_woken               (woken),
      .ack_lock_drop               (lock_drop),
      .ack_dir_lock                (lock_out),
      .ack_haz_line                (line_out),
      .ack_haz_tail                (tail_out),
      .purge_valid                 (purge_valid),
      .purge_set                   (purge_set),
      .purge_core                  (purge_core),
      .dir_ack_uncorr_valid        (uncorr_valid),
      .dir_ack_uncorr              (uncorr),
      .ack_dir_reinstall_valid     (reinstall_valid),
      .ack_dir_reinstall_entry     (reinstall_entry),
      .ack_dir_reinstall_line      (reinstall_line),
      .ack_dir_reinstall_loc       (reinstall_loc),
      .ack_dir_reinstall_state     (reinstall_state),
      .dir_ack_reinstall_ready     (reinstall_ready),
      .dir_ack_reinstall_done      (reinstall_done),
      .dir_ack_reinstall_retry     (reinstall_retry),
      .dir_ack_reinstall_kept      (reinstall_retry),
      .dir_ack_reinstall_park      (reinstall_park),
      .dir_ack_reinstall_wait      (reinstall_wait),
      .dir_ack_reinstall_slot      (reinstall_slot),
      .wake_event                  (wake_event),
      .cleared_event               (cleared_event),
      .cleared_recent              (cleared_recent),
      .dir_ack_reinstall_done_entry(reinstall_done_entry),
      .dir_ack_reinstall_done_loc  (reinstall_done_loc),
      .ack_csr_unexp_valid         (unexp_valid),
      .ack_csr_unexp               (unexp),
      .ack_csr_active              (active)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // An entry is free, claimed by the tracker at the head of a chain, holding
  // that line after the hand-over, or acknowledged with a re-install still owed
  typedef enum {
    M_FREE,
    M_CLAIMED,
    M_HOLDING,
    M_ACKED
  } model_status_e;

  typedef struct {
    model_status_e status;
    int            owner;
    int            slot;
    loc_t          loc;
    state_t        state;
    node_id_t      src_id;
    bit            need;
    bit            busy;
    int            busy_age;
    int            age;
    bit            watch;
    int            watch_count;
    bit            parked;
    bit            on_slot;
    int            park_slot;
    bit            woken;
  } model_entry_t;

  model_entry_t model                        [ NUM_ACK];

  // Chain of every line in arrival order: trackers by index, entries as
  // EntryNode plus the entry. The head tracker's claim is kept per line.
  int           chain                        [NumLines] [$];
  int           head_claim                   [NumLines];
  int           head_age                     [NumLines];
  node_id_t     head_src                     [NumLines];
  bit           tracker_busy                 [ NUM_TRK];
  line_t        line_value                   [NumLines];

  // CompAck of the previous cycle, matched in this one
  bit           pending_valid;
  int           pending_entry;
  node_id_t     pending_src;
  txn_id_t      pending_txn;

  bit           drop_expected;
  int           active_expected;
  bit           first_after_reset;
  bit           reset_release_due;

  // Knobs
  int           claim_pct;
  int           handover_pct;
  int           arrive_pct;
  int           ack_pct;
  int           bad_ack_pct;
  int           uncorr_pct;
  int           ready_pct;
  int           complete_pct;
  int           retry_pct;
  int           owing_ack_pct;
  int           handover_loss_pct;
  bit           reinstall_mode;

  // Counters
  int           error_count;
  int           cycle;
  int           count_claims;
  int           count_fallbacks;
  int           count_full_cycles;
  int           count_same_cycle_handover;
  int           count_releases;
  int           count_wakes;
  int           count_appends;
  int           count_append_at_handover;
  int           count_arrive_at_release;
  int           count_unknown;
  int           count_stale;
  int           count_wrong_src;
  int           count_early;
  int           count_duplicate;
  int           count_uncorr;
  int           count_ack_waits_reinstall;
  int           count_reset_occupied;
  int           count_stream_hits;
  int           count_retries;
  int           count_dones_moved;
  int           count_dones_invalid;
  int           count_handover_losses;
  int           count_uncorr_misses;
  int           count_reinstall_stalls;
  int           count_acked_released_by_done;
  int           count_ack_while_owed;
  int           count_ack_while_in_flight;
  int           count_loss_after_ack;
  int           count_retries_after_ack;
  int           count_watch_cycles;
  int           count_handover_carried;
  int           count_purge_edits;
  int           count_purge_handover;
  int           count_parks;
  int           count_park_woken;
  int           count_park_at_once;
  int           wake_pct;
  int           count_watch_losses;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    error_count++;
  endfunction

  function automatic void model_clear();
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      model[entry].status = M_FREE;
      model[entry].need   = 1'b0;
      model[entry].busy   = 1'b0;
      model[entry].loc    = '0;
      model[entry].age    = 0;
      model[entry].watch  = 1'b0;
      model[entry].parked = 1'b0;
      model[entry].woken  = 1'b0;
      model[entry].watch_count = LOST_WATCH - 1;
    end
    for (int slot = 0; slot < NumLines; slot++) begin
      chain[slot].delete();
      head_claim[slot] = NoClaim;
      head_age[slot]   = 0;
    end
    for (int index = 0; index < NUM_TRK; index++) tracker_busy[index] = 1'b0;
    pending_valid     = 1'b0;
    drop_expected     = 1'b0;
    active_expected   = 0;
    first_after_reset = 1'b1;
  endfunction

  // A state with a purged core: its pointer leaves EX, SH1, SH2 or SH3 and
  // the higher pointers move down. Other formats are kept.
  function automatic state_t purged(state_t state, core_id_t core);
    state_t   next;
    core_id_t kept  [$];
    int       count;
    bit       found;
    count = (state.fmt == FMT_EX || state.fmt == FMT_SH1) ? 1 : (state.fmt == FMT_SH2) ? 2 :
        (state.fmt == FMT_SH3) ? 3 : 0;
    found = 1'b0;
    for (int position = 0; position < count; position++) begin
      if (!found && state.sharers[position*CORE_W+:CORE_W] == core) found = 1'b1;
      else kept.push_back(state.sharers[position*CORE_W+:CORE_W]);
    end
    if (!found) return state;
    next = '0;
    foreach (kept[position]) next.sharers[position*CORE_W+:CORE_W] = kept[position];
    unique case (kept.size())
      0:       next.fmt = FMT_INV;
      1:       next.fmt = FMT_SH1;
      default: next.fmt = FMT_SH2;
    endcase
    return next;
  endfunction

  function automatic bit holding(int entry);
    return (model[entry].status == M_HOLDING) || (model[entry].status == M_ACKED);
  endfunction

  function automatic int pick_idle_tracker();
    int candidates[$];
    for (int index = 0; index < NUM_TRK; index++)
    if (!tracker_busy[index]) candidates.push_back(index);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_entry(model_status_e wanted);
    int candidates[$];
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (model[entry].status == wanted) candidates.push_back(entry);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_owing_entry();
    int candidates[$];
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (model[entry].status == M_HOLDING && (model[entry].need || model[entry].busy))
        candidates.push_back(entry);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // A location is rarely invalid, which no read flow hands over but the
  // table must still carry without a lock
  function automatic loc_t random_loc();
    loc_t loc;
    loc.valid = ($urandom_range(15) != 0);
    loc.in_vic = ($urandom_range(3) == 0);
    loc.index = loc.in_vic ? $bits(loc.index)'($urandom_range(NUM_VIC - 1)) :
        $bits(loc.index)'($urandom_range(NUM_WAYS - 1));
    return loc;
  endfunction

  function automatic bit uncorr_matches(loc_t loc, int slot);
    return loc.valid && !loc.in_vic && (loc.index == $bits(loc.index)'(uncorr.way)) &&
        (line_set(line_value[slot]) == uncorr.set);
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================

  task automatic step();
    bit   [NUM_ACK-1:0] ack_hit;
    bit   [NUM_ACK-1:0] uncorr_hit;
    bit   [NUM_ACK-1:0] release_entry;
    bit   [NUM_ACK-1:0] finished_entry;
    bit   [NUM_ACK-1:0] watch_entry;
    bit   [NUM_ACK-1:0] back_entry;
    bit   [NUM_ACK-1:0] retry_entry;
    bit   [NUM_ACK-1:0] park_entry;
    bit   [NUM_ACK-1:0] wait_entry;
    bit   [NUM_ACK-1:0] tail_expected;
    bit   [NUM_ACK-1:0] locked_before;
    bit   [NUM_TRK-1:0] woken_expected;
    bit                 unexp_expected;
    bit                 any_free;
    int                 claim_slot;
    int                 handover_slot;
    int                 arrive_slot;
    int                 arrive_trk;
    int                 append_to;
    int                 back_pick;
    int                 slot_order     [$];
    int                 busy_now       [$];
    int                 kind;
    int                 entry;
    int                 head;
    int                 drop_next;
    int                 active_now;
    loc_t               back_loc;

    @(negedge clk);
    cycle++;
    if (reset_release_due) begin
      rst_n             = 1'b1;
      reset_release_due = 1'b0;
    end

    // Registered outputs against the model
    any_free = 1'b0;
    for (int index = 0; index < NUM_ACK; index++)
      if (model[index].status == M_FREE) any_free = 1'b1;
    if (first_after_reset) begin
      if (offer_valid !== 1'b0) fail("entry offered in the first cycle after reset");
    end else if (offer_valid !== any_free) begin
      fail($sformatf("offer valid %b, model has a free entry: %b", offer_valid, any_free));
    end else if (offer_valid && model[offer_entry].status != M_FREE) begin
      fail($sformatf("offered entry %0d is not free", offer_entry));
    end
    if (!any_free) count_full_cycles++;
    for (int index = 0; index < NUM_ACK; index++) begin
      bit locked;
      locked = holding(index) && model[index].loc.valid && !model[index].watch;
      if (lock_out[index].loc.valid !== locked) begin
        fail($sformatf(
             "entry %0d lock valid %b, expected %b", index, lock_out[index].loc.valid, locked));
      end else if (locked && (lock_out[index].loc !== model[index].loc ||
                              lock_out[index].set !== line_set(
              line_value[model[index].slot]
          ))) begin
        fail($sformatf("entry %0d lock %p, expected %p", index, lock_out[index], model[index].loc));
      end
      if (holding(index) && line_out[index] !== line_value[model[index].slot]) begin
        fail($sformatf(
             "entry %0d line %h, expected %h", index, line_out[index], line_value[model[index].slot]
             ));
      end
    end
    if (lock_drop !== drop_expected)
      fail($sformatf("lock drop %b, expected %b", lock_drop, drop_expected));
    if (active !== (ACK_W + 1)'(active_expected)) begin
      fail($sformatf("active %0d, expected %0d", active, active_expected));
    end

    // Directory events of this cycle: uncorrectable way, re-install answer
    claim_valid     = 1'b0;
    handover_valid  = 1'b0;
    handover_lost   = 1'b0;
    append_valid    = 1'b0;
    comp_ack_valid  = 1'b0;
    uncorr_valid    = 1'b0;
    reinstall_done  = 1'b0;
    reinstall_retry = 1'b0;
    reinstall_park  = 1'b0;
    reinstall_wait  = 1'b0;
    reinstall_slot  = binv_idx_t'($urandom);
    uncorr          = '0;
    // Wake events and CLEARED slots, registered as the trackers see them
    wake_event      = ($urandom_range(99) < wake_pct);
    // A purge operation on the set of a held line, naming one of its cores
    purge_valid     = ($urandom_range(99) < wake_pct / 2);
    purge_set       = set_idx_t'($urandom);
    purge_core      = core_id_t'($urandom);
    entry           = pick_entry(($urandom_range(1) == 0) ? M_HOLDING : M_ACKED);
    if (purge_valid && entry >= 0) begin
      purge_set  = line_set(line_value[model[entry].slot]);
      purge_core = model[entry].state.sharers[$urandom_range(2)*CORE_W+:CORE_W];
    end
    cleared_event = '0;
    if ($urandom_range(99) < wake_pct) cleared_event[$urandom_range(NUM_BINV-1)] = 1'b1;
    cleared_recent = '0;
    if ($urandom_range(99) < wake_pct) cleared_recent[$urandom_range(NUM_BINV-1)] = 1'b1;
    if ($urandom_range(999) < uncorr_pct) begin
      uncorr_valid = 1'b1;
      uncorr.set   = set_idx_t'($urandom);
      uncorr.way   = $bits(uncorr.way)'($urandom_range(NUM_WAYS - 1));
      entry        = pick_entry(($urandom_range(1) == 0) ? M_HOLDING : M_ACKED);
      if (entry >= 0 && model[entry].loc.valid && !model[entry].loc.in_vic) begin
        uncorr.set = line_set(line_value[model[entry].slot]);
        uncorr.way = $bits(uncorr.way)'(model[entry].loc.index);
      end
    end
    back_pick = -1;
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].busy && model[index].busy_age >= 2) busy_now.push_back(index);
    end
    if (busy_now.size() > 0 && $urandom_range(3) == 0) begin
      back_pick            = busy_now[$urandom_range(busy_now.size()-1)];
      back_loc             = random_loc();
      reinstall_done       = 1'b1;
      reinstall_done_entry = ack_idx_t'(back_pick);
      reinstall_done_loc   = back_loc;
      // Retry instead of done
      if (reinstall_mode && $urandom_range(99) < retry_pct) begin
        reinstall_done = 1'b0;
        unique case ($urandom_range(
            2
        ))
          0:       reinstall_retry = 1'b1;
          1:       reinstall_park = 1'b1;
          default: reinstall_wait = 1'b1;
        endcase
      end
    end
    reinstall_ready = ($urandom_range(99) < ready_pct);

    // Claims and the hand-over of one head tracker
    for (int slot = 0; slot < NumLines; slot++) slot_order.push_back(slot);
    slot_order.shuffle();
    claim_slot    = -1;
    handover_slot = -1;
    foreach (slot_order[order]) begin
      int slot;
      slot = slot_order[order];
      if (chain[slot].size() == 0 || chain[slot][0] >= EntryNode) continue;
      if (head_claim[slot] >= 0 && handover_slot < 0 && $urandom_range(99) < handover_pct) begin
        handover_slot = slot;
      end
    end
    foreach (slot_order[order]) begin
      int slot;
      slot = slot_order[order];
      if (chain[slot].size() == 0 || chain[slot][0] >= EntryNode) continue;
      if (head_claim[slot] != NoClaim || claim_slot >= 0) continue;
      if ($urandom_range(99) >= claim_pct) continue;
      if (offer_valid && !first_after_reset) begin
        claim_slot  = slot;
        claim_valid = 1'b1;
        claim_trk   = trk_idx_t'(chain[slot][0]);
        count_claims++;
        if (handover_slot < 0 && $urandom_range(2) == 0) begin
          handover_slot = slot;
          count_same_cycle_handover++;
        end
      end else begin
        head_claim[slot] = Fallback;
        count_fallbacks++;
      end
    end
    if (handover_slot >= 0) begin
      handover_valid = 1'b1;
      handover_entry  = (handover_slot == claim_slot) ? offer_entry :
          ack_idx_t'(head_claim[handover_slot]);
      handover_line = line_value[handover_slot];
      handover_loc = random_loc();
      handover_state = state_t'($urandom);
      handover_core = core_id_t'(head_src[handover_slot]);
      handover_tail = (chain[handover_slot].size() == 1);
      handover_next = handover_tail ? trk_idx_t'($urandom) : trk_idx_t'(chain[handover_slot][1]);
      // A loss that the tracker saw between the beats of a streamed CompData
      handover_lost = reinstall_mode && ($urandom_range(99) < handover_loss_pct);
      // Loss of the way being handed over
      if (reinstall_mode && !uncorr_valid && $urandom_range(99) < handover_loss_pct) begin
        uncorr_valid = 1'b1;
        handover_loc.valid = 1'b1;
        handover_loc.in_vic = 1'b0;
        handover_loc.index = $bits(handover_loc.index)'($urandom_range(NUM_WAYS - 1));
        uncorr.set = line_set(handover_line);
        uncorr.way = $bits(uncorr.way)'(handover_loc.index);
      end else if (uncorr_valid && $urandom_range(1) == 0 && !handover_loc.in_vic) begin
        uncorr.set = line_set(handover_line);
        uncorr.way = $bits(uncorr.way)'(handover_loc.index);
      end
    end

    // CompAck arriving now, matched next cycle
    if ($urandom_range(99) < ack_pct) begin
      kind            = $urandom_range(99);
      comp_ack_valid  = 1'b1;
      comp_ack_txn_id = txn_id_t'($urandom);
      comp_ack_src_id = node_id_t'($urandom_range(NUM_REQ - 1));
      entry           = pick_entry(M_HOLDING);
      // Good CompAck to an entry that owes a re-install
      if (reinstall_mode && $urandom_range(99) < owing_ack_pct && pick_owing_entry() >= 0) begin
        entry = pick_owing_entry();
        kind  = 99;
      end
      if (kind >= bad_ack_pct && entry >= 0) begin
        comp_ack_dbid   = ack_dbid(ack_idx_t'(entry));
        comp_ack_src_id = model[entry].src_id;
      end else begin
        unique case ($urandom_range(
            4
        ))
          0: begin
            comp_ack_dbid = ($urandom_range(1) == 0) ? dbid_t'($urandom_range(ACK_DBID_BASE - 1)) :
                dbid_t'($urandom_range(255, ACK_DBID_BASE + NUM_ACK));
          end
          1: begin
            entry = pick_entry(M_FREE);
            comp_ack_dbid = ack_dbid(ack_idx_t'((entry >= 0) ? entry : 0));
          end
          2: begin
            entry = pick_entry(M_HOLDING);
            comp_ack_dbid = ack_dbid(ack_idx_t'((entry >= 0) ? entry : 0));
            if (entry >= 0) comp_ack_src_id = model[entry].src_id ^ node_id_t'(1);
          end
          3: begin
            entry = pick_entry(M_CLAIMED);
            comp_ack_dbid = ack_dbid(ack_idx_t'((entry >= 0) ? entry : 0));
            if (entry >= 0) comp_ack_src_id = head_src[model[entry].slot];
          end
          default: begin
            entry = pick_entry(M_ACKED);
            comp_ack_dbid = ack_dbid(ack_idx_t'((entry >= 0) ? entry : 0));
            if (entry >= 0) comp_ack_src_id = model[entry].src_id;
          end
        endcase
      end
    end

    // Expected matches and releases of this cycle
    unexp_expected = pending_valid;
    for (int index = 0; index < NUM_ACK; index++) begin
      ack_hit[index] = pending_valid && (pending_entry == index) &&
          (model[index].status == M_HOLDING) && (model[index].src_id == pending_src);
      if (ack_hit[index]) unexp_expected = 1'b0;
      back_entry[index]  = (back_pick == index) && reinstall_done;
      retry_entry[index] = (back_pick == index) && reinstall_retry;
      park_entry[index]  = (back_pick == index) && reinstall_park;
      wait_entry[index]  = (back_pick == index) && reinstall_wait;
      uncorr_hit[index]  = 1'b0;
      if (uncorr_valid) begin
        if (handover_valid && handover_entry == ack_idx_t'(index)) begin
          uncorr_hit[index] = uncorr_matches(handover_loc, handover_slot);
        end else if (holding(index)) begin
          uncorr_hit[index] = uncorr_matches(model[index].loc, model[index].slot);
        end
      end
      // Leaves once acknowledged, with no re-install owed or still in flight
      finished_entry[index] = (ack_hit[index] || model[index].status == M_ACKED) &&
          !model[index].need && !uncorr_hit[index] && !model[index].parked &&
          (!model[index].busy || back_entry[index]);
      // A finished entry with a main-array lock hides it and keeps its line
      // for the watch, and while lost pulses follow
      watch_entry[index] = holding(index) && model[index].loc.valid && !model[index].loc.in_vic &&
          !back_entry[index];
      release_entry[index] = finished_entry[index] && (!watch_entry[index] ||
          (model[index].watch && model[index].watch_count == 0 && !uncorr_valid));
      if (finished_entry[index] && !release_entry[index]) count_watch_cycles++;
      if (model[index].watch && uncorr_hit[index]) count_watch_losses++;
      if (ack_hit[index] && !release_entry[index]) count_ack_waits_reinstall++;
      if (release_entry[index] && back_entry[index]) count_acked_released_by_done++;
      if (ack_hit[index] && model[index].need) count_ack_while_owed++;
      if (ack_hit[index] && model[index].busy) count_ack_while_in_flight++;
      if (uncorr_hit[index] && model[index].status == M_ACKED) count_loss_after_ack++;
      if (retry_entry[index] && model[index].status == M_ACKED) count_retries_after_ack++;
    end
    woken_expected = '0;
    for (int index = 0; index < NUM_ACK; index++) begin
      tail_expected[index] = 1'b0;
      if (holding(index)) begin
        head = chain[model[index].slot][0];
        if (head != EntryNode + index)
          fail($sformatf("model: entry %0d is not its chain head", index));
        tail_expected[index] = (chain[model[index].slot].size() == 1) && !release_entry[index];
        if (release_entry[index] && chain[model[index].slot].size() > 1) begin
          woken_expected[chain[model[index].slot][1]] = 1'b1;
        end
      end
    end

    // One arrival from intake
    arrive_slot = -1;
    append_to   = -1;
    if ($urandom_range(99) < arrive_pct) begin
      arrive_trk = pick_idle_tracker();
      if (arrive_trk >= 0) begin
        arrive_slot = $urandom_range(NumLines - 1);
        if (chain[arrive_slot].size() == 1) begin
          head = chain[arrive_slot][0];
          if (head >= EntryNode && tail_expected[head-EntryNode]) begin
            append_to = head - EntryNode;
          end else if (head >= EntryNode) begin
            count_arrive_at_release++;
          end else if (handover_slot == arrive_slot) begin
            append_to = handover_entry;
            count_append_at_handover++;
          end
        end
        if (append_to >= 0) begin
          append_valid = 1'b1;
          append_entry = ack_idx_t'(append_to);
          append_trk   = trk_idx_t'(arrive_trk);
          count_appends++;
        end
      end
    end

    // Claimed entry looked up by a tracker, half of the time one that claimed
    stream_trk = trk_idx_t'($urandom);
    entry      = pick_entry(M_CLAIMED);
    if (entry >= 0 && $urandom_range(1) == 0) stream_trk = trk_idx_t'(model[entry].owner);

    // Combinational outputs
    #1;
    entry = -1;
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].status == M_CLAIMED && model[index].owner == int'(stream_trk)) entry = index;
    end
    if (stream_hit !== (entry >= 0) || (entry >= 0 && stream_entry !== ack_idx_t'(entry))) begin
      fail($sformatf(
           "tracker %0d finds entry %b/%0d, expected %0d",
           stream_trk,
           stream_hit,
           stream_entry,
           entry
           ));
    end
    if (entry >= 0) count_stream_hits++;
    for (int index = 0; index < NUM_ACK; index++) begin
      if (tail_out[index] !== tail_expected[index]) begin
        fail($sformatf(
             "entry %0d tail %b, expected %b", index, tail_out[index], tail_expected[index]));
      end
    end
    if (woken !== woken_expected) fail($sformatf("woken %h, expected %h", woken, woken_expected));
    if (unexp_valid !== unexp_expected) begin
      fail($sformatf("unexpected CompAck %b, expected %b", unexp_valid, unexp_expected));
    end else if (unexp_valid && (unexp.src_id !== pending_src || unexp.txn_id !== pending_txn ||
                                 unexp.opcode !== RSP_COMP_ACK)) begin
      fail($sformatf("unexpected CompAck logged as %p", unexp));
    end
    if (reinstall_valid) begin
      if (!model[reinstall_entry].need || model[reinstall_entry].busy) begin
        fail($sformatf("re-install of entry %0d, which owes none", reinstall_entry));
      end else if (reinstall_line !== line_value[model[reinstall_entry].slot] ||
                   reinstall_loc !== model[reinstall_entry].loc ||
                   reinstall_state !== model[reinstall_entry].state) begin
        fail($sformatf(
             "re-install of entry %0d carries the wrong line, location or state", reinstall_entry));
      end
    end else begin
      for (int index = 0; index < NUM_ACK; index++) begin
        if (model[index].need && !model[index].busy) begin
          fail($sformatf("entry %0d owes a re-install that is not requested", index));
        end
      end
    end

    if (reinstall_valid && !reinstall_ready) count_reinstall_stalls++;
    if (uncorr_valid && uncorr_hit == '0) count_uncorr_misses++;

    // Model update at the edge
    drop_next  = 0;
    active_now = 0;
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].status != M_FREE) active_now++;
      locked_before[index] = holding(index) && model[index].loc.valid && !model[index].watch;
    end
    // A wake event while a re-install is in the directory lets its PARK send
    // again at once. One in the cycle the re-install is sent was seen by it.
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].busy && wake_event && !park_entry[index] && !wait_entry[index]) begin
        model[index].woken = 1'b1;
      end
    end
    if (reinstall_valid && reinstall_ready) begin
      model[reinstall_entry].need     = 1'b0;
      model[reinstall_entry].busy     = 1'b1;
      model[reinstall_entry].busy_age = 0;
      model[reinstall_entry].woken    = 1'b0;
      model[reinstall_entry].parked   = 1'b0;
    end
    for (int index = 0; index < NUM_ACK; index++) begin
      if (!finished_entry[index] || release_entry[index] || !watch_entry[index]) begin
        model[index].watch       = 1'b0;
        model[index].watch_count = LOST_WATCH - 1;
      end else begin
        if (model[index].watch && model[index].watch_count != 0) model[index].watch_count--;
        model[index].watch = 1'b1;
      end
    end
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].busy) model[index].busy_age++;
      if (model[index].status != M_FREE) model[index].age++;
      if (back_entry[index]) begin
        model[index].busy = 1'b0;
        model[index].loc  = back_loc;
        if (back_loc.valid) count_dones_moved++;
        else count_dones_invalid++;
      end
      if (retry_entry[index]) begin
        // The CLEARED of its own back-invalidation moves the lock
        model[index].busy = 1'b0;
        model[index].need = 1'b1;
        model[index].loc  = back_loc;
        count_retries++;
      end
      // PARK waits for a wake event and WAIT for the CLEARED of its slot,
      // unless one came after the re-install was sent
      if (model[index].parked) begin
        if (model[index].on_slot ? cleared_event[model[index].park_slot] : wake_event) begin
          model[index].parked = 1'b0;
          model[index].need   = 1'b1;
          count_park_woken++;
        end
      end
      if (park_entry[index] || wait_entry[index]) begin
        model[index].busy = 1'b0;
        if (park_entry[index] ? (model[index].woken || wake_event) :
            (cleared_recent[reinstall_slot] || cleared_event[reinstall_slot])) begin
          model[index].need = 1'b1;
          count_park_at_once++;
        end else begin
          model[index].parked    = 1'b1;
          model[index].on_slot   = wait_entry[index];
          model[index].park_slot = reinstall_slot;
          count_parks++;
        end
      end
      if (uncorr_hit[index]) begin
        model[index].need = 1'b1;
        count_uncorr++;
      end
      if (ack_hit[index]) model[index].status = M_ACKED;
      if (release_entry[index]) begin
        model[index].status = M_FREE;
        model[index].loc    = '0;
        model[index].age    = 0;
        count_releases++;
        void'(chain[model[index].slot].pop_front());
        if (chain[model[index].slot].size() > 0) begin
          head_claim[model[index].slot] = NoClaim;
          head_src[model[index].slot]   = node_id_t'($urandom_range(NUM_CORES - 1));
          head_age[model[index].slot]   = 0;
          count_wakes++;
        end
      end
    end
    if (purge_valid) begin
      for (int index = 0; index < NUM_ACK; index++) begin
        if (holding(index) && line_set(line_value[model[index].slot]) == purge_set) begin
          if (purged(model[index].state, purge_core) != model[index].state) count_purge_edits++;
          model[index].state = purged(model[index].state, purge_core);
        end
      end
    end
    if (claim_valid) begin
      model[offer_entry].status = M_CLAIMED;
      model[offer_entry].owner  = int'(claim_trk);
      model[offer_entry].slot   = claim_slot;
      head_claim[claim_slot]    = offer_entry;
    end
    if (handover_valid) begin
      entry                                 = handover_entry;
      tracker_busy[chain[handover_slot][0]] = 1'b0;
      chain[handover_slot][0]               = EntryNode + entry;
      head_claim[handover_slot]             = NoClaim;
      model[entry].status                   = M_HOLDING;
      model[entry].slot                     = handover_slot;
      model[entry].loc                      = handover_loc;
      model[entry].state                    = handover_state;
      model[entry].src_id                   = head_src[handover_slot];
      model[entry].age                      = 0;
      if (uncorr_hit[entry]) begin
        model[entry].need = 1'b1;
        count_handover_losses++;
      end
      if (handover_lost) begin
        model[entry].need = 1'b1;
        count_handover_carried++;
      end
      if (purge_valid && line_set(handover_line) == purge_set) begin
        model[entry].state = purged(handover_state, purge_core);
        count_purge_handover++;
      end
    end
    // Any lock that went away is a drop, seen in the next cycle
    for (int index = 0; index < NUM_ACK; index++) begin
      if (locked_before[index] && !(holding(
              index
          ) && model[index].loc.valid && !model[index].watch)) begin
        drop_next = 1;
      end
    end
    if (arrive_slot >= 0) begin
      tracker_busy[arrive_trk] = 1'b1;
      if (chain[arrive_slot].size() == 0) begin
        head_claim[arrive_slot] = NoClaim;
        head_src[arrive_slot]   = node_id_t'($urandom_range(NUM_CORES - 1));
        head_age[arrive_slot]   = 0;
      end
      chain[arrive_slot].push_back(arrive_trk);
    end

    // Head trackers that finish by themselves (fallback or no CompAck flow)
    for (int slot = 0; slot < NumLines; slot++) begin
      if (chain[slot].size() == 0 || chain[slot][0] >= EntryNode) continue;
      head_age[slot]++;
      if (head_claim[slot] >= 0) continue;
      if (slot == arrive_slot && chain[slot].size() == 1) continue;
      if ($urandom_range(99) < complete_pct) begin
        tracker_busy[chain[slot][0]] = 1'b0;
        void'(chain[slot].pop_front());
        head_claim[slot] = NoClaim;
        head_src[slot]   = node_id_t'($urandom_range(NUM_CORES - 1));
        head_age[slot]   = 0;
      end
    end

    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].age > EntryAgeLimit) begin
        $fatal(1, "watchdog: entry %0d busy for %0d cycles (%s, need %b, busy %b)", index,
               model[index].age, model[index].status.name(), model[index].need, model[index].busy);
      end
    end

    pending_valid = comp_ack_valid && dbid_is_ack(comp_ack_dbid);
    pending_entry = int'(comp_ack_dbid) - ACK_DBID_BASE;
    pending_src   = comp_ack_src_id;
    pending_txn   = comp_ack_txn_id;
    if (comp_ack_valid && !dbid_is_ack(comp_ack_dbid)) count_unknown++;
    if (pending_valid && !ack_hit_next(pending_entry)) begin
      unique case (model[pending_entry].status)
        M_FREE:    count_stale++;
        M_CLAIMED: count_early++;
        M_ACKED:   count_duplicate++;
        default:   count_wrong_src++;
      endcase
    end
    drop_expected     = (drop_next != 0);
    active_expected   = active_now;
    first_after_reset = 1'b0;
  endtask

  // Whether the CompAck registered now will be accepted, by the model's rule
  function automatic bit ack_hit_next(int entry);
    return (model[entry].status == M_HOLDING) && (model[entry].src_id == pending_src);
  endfunction

  // ==========================================================================
  // Reset with entries occupied
  // ==========================================================================

  task automatic reset_now();
    int occupied;
    occupied = 0;
    for (int index = 0; index < NUM_ACK; index++) if (model[index].status != M_FREE) occupied++;
    if (occupied > 0) count_reset_occupied++;
    @(negedge clk);
    rst_n           = 1'b0;
    claim_valid     = 1'b0;
    handover_valid  = 1'b0;
    append_valid    = 1'b0;
    comp_ack_valid  = 1'b0;
    uncorr_valid    = 1'b0;
    reinstall_done  = 1'b0;
    reinstall_retry = 1'b0;
    reinstall_park  = 1'b0;
    reinstall_wait  = 1'b0;
    wake_event      = 1'b0;
    cleared_event   = '0;
    cleared_recent  = '0;
    purge_valid     = 1'b0;
    #1;
    if (offer_valid !== 1'b0 || reinstall_valid !== 1'b0 || unexp_valid !== 1'b0 ||
        lock_drop !== 1'b0 || woken !== '0) begin
      fail("an output is active in reset");
    end
    repeat (2) @(negedge clk);
    for (int index = 0; index < NUM_ACK; index++) begin
      if (lock_out[index].loc.valid !== 1'b0) fail($sformatf("entry %0d locked in reset", index));
    end
    model_clear();
    reset_release_due = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic set_knobs(int phase);
    claim_pct    = $urandom_range(10, 90);
    handover_pct = $urandom_range(20, 90);
    arrive_pct   = $urandom_range(10, 80);
    ack_pct      = $urandom_range(5, 60);
    bad_ack_pct  = $urandom_range(5, 30);
    uncorr_pct   = $urandom_range(0, 40);
    ready_pct    = $urandom_range(20, 100);
    complete_pct = $urandom_range(2, 20);
    // Every fourth period holds CompAcks back so that the table fills
    if (phase % 4 == 1) ack_pct = 0;
    if (reinstall_mode) begin
      uncorr_pct        = $urandom_range(50, 300);
      ready_pct         = $urandom_range(20, 90);
      retry_pct         = $urandom_range(10, 60);
      owing_ack_pct     = $urandom_range(30, 90);
      handover_loss_pct = $urandom_range(5, 30);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > CycleLimit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  initial begin
    string test_name;

    error_count       = 0;
    cycle             = 0;
    count_stream_hits = 0;
    reset_release_due = 1'b0;
    rst_n             = 1'b0;
    claim_valid       = 1'b0;
    handover_valid    = 1'b0;
    append_valid      = 1'b0;
    comp_ack_valid    = 1'b0;
    uncorr_valid      = 1'b0;
    uncorr            = '0;
    reinstall_done    = 1'b0;
    reinstall_retry   = 1'b0;
    reinstall_park    = 1'b0;
    reinstall_wait    = 1'b0;
    wake_event        = 1'b0;
    cleared_event     = '0;
    cleared_recent    = '0;
    purge_valid       = 1'b0;
    wake_pct          = 10;
    reinstall_ready   = 1'b0;
    retry_pct         = 0;
    owing_ack_pct     = 0;
    handover_loss_pct = 0;
    reinstall_mode    = 0;
    if ($value$plusargs("test=%s", test_name)) reinstall_mode = (test_name == "reinstall");
    for (int slot = 0; slot < NumLines; slot++) begin
      line_value[slot] = line_t'({$urandom, $urandom});
    end
    // Two lines share a set, so that an uncorrectable way can hit either
    line_value[1][SET_W-1:0] = line_value[0][SET_W-1:0];
    model_clear();
    set_knobs(0);
    repeat (3) @(negedge clk);
    reset_release_due = 1'b1;

    for (int iteration = 0; iteration < RandomCycles; iteration++) begin
      if (iteration % KnobPeriod == 0) set_knobs(iteration / KnobPeriod);
      if (iteration >= ResetCycle && count_reset_occupied == 0 && iteration < RandomCycles - 2000) begin
        if (active_expected > NUM_ACK / 2) reset_now();
      end
      step();
    end

    // Drain: acknowledge every entry and let the re-installs finish
    claim_pct         = 0;
    arrive_pct        = 0;
    uncorr_pct        = 0;
    ready_pct         = 100;
    ack_pct           = 100;
    bad_ack_pct       = 0;
    retry_pct         = 0;
    handover_loss_pct = 0;
    handover_pct      = 100;
    complete_pct      = 100;
    for (int round = 0; round < 40 * NUM_ACK; round++) step();
    for (int index = 0; index < NUM_ACK; index++) begin
      if (model[index].status != M_FREE)
        fail($sformatf("entry %0d not free after the drain", index));
    end

    $display("claims %0d, fallbacks %0d, full cycles %0d, claim and hand-over together %0d",
             count_claims, count_fallbacks, count_full_cycles, count_same_cycle_handover);
    $display(
        "releases %0d, wakes %0d, appends %0d, appends at hand-over %0d, arrivals at release %0d",
        count_releases, count_wakes, count_appends, count_append_at_handover,
        count_arrive_at_release);
    $display("CompAck unknown %0d, stale %0d, wrong source %0d, early %0d, duplicate %0d",
             count_unknown, count_stale, count_wrong_src, count_early, count_duplicate);
    $display("uncorrectable hits %0d, CompAcks waiting for a re-install %0d, resets occupied %0d",
             count_uncorr, count_ack_waits_reinstall, count_reset_occupied);
    $display("claimed entries found by their tracker %0d", count_stream_hits);
    $display("re-install retries %0d, stalls %0d, dones to a way %0d, dones invalid %0d",
             count_retries, count_reinstall_stalls, count_dones_moved, count_dones_invalid);
    $display("losses at hand-over %0d, losses naming no entry %0d, entries freed by done %0d",
             count_handover_losses, count_uncorr_misses, count_acked_released_by_done);
    $display(
        "CompAcks while owed %0d, in flight %0d, losses after CompAck %0d, retries after CompAck %0d",
        count_ack_while_owed, count_ack_while_in_flight, count_loss_after_ack,
        count_retries_after_ack);
    $display("cycles watching a hidden lock %0d, losses while watching %0d", count_watch_cycles,
             count_watch_losses);
    $display("losses carried by a hand-over %0d", count_handover_carried);
    $display("purges that changed a kept state %0d, at a hand-over %0d", count_purge_edits,
             count_purge_handover);
    $display("re-installs parked %0d, sent again after a wake %0d, at once after a recent one %0d",
             count_parks, count_park_woken, count_park_at_once);
    if (reinstall_mode && (count_watch_losses == 0 || count_handover_carried == 0 ||
        count_parks == 0 || count_park_woken == 0 || count_park_at_once == 0 ||
        count_retries == 0 || count_reinstall_stalls == 0 ||
        count_ack_while_owed == 0 || count_ack_while_in_flight == 0 ||
        count_loss_after_ack == 0 || count_retries_after_ack == 0 ||
        count_dones_moved == 0 || count_dones_invalid == 0 || count_handover_losses == 0 ||
        count_uncorr_misses == 0 || count_acked_released_by_done == 0 ||
        count_ack_waits_reinstall == 0)) begin
      fail("a required re-install case was not reached");
    end
    if (count_fallbacks == 0 || count_full_cycles == 0 || count_same_cycle_handover == 0 ||
        count_wakes == 0 || count_append_at_handover == 0 || count_arrive_at_release == 0 ||
        count_unknown == 0 || count_stale == 0 || count_wrong_src == 0 || count_early == 0 ||
        count_duplicate == 0 || count_uncorr == 0 || count_ack_waits_reinstall == 0 ||
        count_reset_occupied == 0 || count_stream_hits == 0 || count_watch_cycles == 0 ||
        count_purge_edits == 0) begin
      fail("a required case was not reached");
    end
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
