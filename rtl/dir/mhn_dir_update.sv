// ============================================================================
// mhn_dir_update.sv : D3 decision, row and victim changes
// ============================================================================

module mhn_dir_update
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input dir_stage_op_t                op,
    input dir_match_t                   match,
    input vic_match_t                   vic,
    input dir_data_row_t                row,
    input logic                         corrected,
    input logic                         victim_enable,
    input logic          [NUM_BINV-1:0] binv_busy,
    input vic_entry_t                   binv_entry,
    input vic_entry_t                   refill_entry,
    input logic          [NUM_WAYS-1:0] locked_ways,
    input logic          [NUM_WAYS-1:0] pinned_ways,

    output dir_trk_rsp_t    rsp,
    output logic            row_write,
    output dir_data_row_t   new_row,
    output vic_commit_t     vic_commit,
    output vic_purge_t      vic_purge,
    output logic            binv_start_valid,
    output dir_binv_start_t binv_start,
    output logic            count_vic_hit,
    output logic            count_binv_ovf,
    output logic            count_binv_other
);

  // ==========================================================================
  // Flow
  // ==========================================================================

  set_idx_t     set;
  flow_t        flow;
  flow_t        reinstall_flow;
  logic         new_valid;
  entry_t       new_entry;
  logic         is_reinstall;
  logic         is_purge;

  lookup_info_t lookup_info;
  clear_info_t  clear_info;
  state_t       reinstall_state;
  core_id_t     purge_core;

  assign is_reinstall    = (op.op == DIR_OP_REINSTALL);
  assign is_purge        = (op.op == DIR_OP_PURGE);
  assign lookup_info     = info_lookup(op.info);
  assign clear_info      = info_clear(op.info);
  assign reinstall_state = info_state(op.info);
  assign purge_core      = info_core(op.info);

  // A re-install writes the state that its client's lookup wrote, and has no
  // flow of its own
  always_comb begin
    reinstall_flow      = '0;
    reinstall_flow.next = reinstall_state;
  end

  assign set = line_set(op.line);
  assign flow = is_reinstall ? reinstall_flow : flow_decode(
      lookup_info.opcode, match.prior, lookup_info.src_id
  );
  assign new_valid = (flow.next.fmt != FMT_INV);

  // A way that the flow leaves invalid keeps its tag, because every invalid
  // state of the flow table has empty sharers and nothing matches on an
  // invalid entry. This keeps the new-state decode off the row data select.
  assign new_entry.tag = line_tag(op.line);
  assign new_entry.fmt = flow.next.fmt;
  assign new_entry.sharers = flow.next.sharers;

  // ==========================================================================
  // Free back-invalidation slot
  // ==========================================================================

  logic      slot_free;
  binv_idx_t free_slot;

  always_comb begin
    slot_free = !(&binv_busy);
    free_slot = '0;
    for (int slot = NUM_BINV - 1; slot >= 0; slot--) begin
      if (!binv_busy[slot]) begin
        free_slot = BINV_W'(slot);
      end
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  logic is_clear;
  logic hit_replay;
  logic target_replay;
  logic replay;
  logic start_candidate;
  logic clear_way;
  logic clear_entry;
  logic wait_way;
  logic wait_entry;
  logic hold;
  logic lookup;
  logic way_hit;
  logic entry_hit;
  logic miss;
  logic promote_free;
  logic promote_swap;
  logic promote_blocked;
  logic entry_update;
  logic entry_drop;
  logic fill_free;
  logic need_entry;
  logic demote;
  logic straight;
  logic entry_open;
  logic demote_now;
  logic straight_now;
  logic start_in_place;
  logic start_entry;
  logic park;
  logic way_freed;
  logic refill;

  assign is_clear = (op.op == DIR_OP_CLEAR);
  assign clear_way = is_clear && !clear_info.loc.in_vic;
  assign clear_entry = is_clear && clear_info.loc.in_vic;

  // The commit ahead changed the victim entry that holds the line, so its
  // state is stale
  assign hit_replay = !is_clear && !is_purge && !match.hit && vic.hit && vic.hit_taken;

  // A pinned way or a draining entry is left alone until its clear
  assign wait_way = !is_clear && !is_purge && match.hit && match.pinned;
  assign wait_entry = !is_clear && !is_purge && !match.hit && vic.hit && vic.draining &&
      !vic.hit_taken;
  assign hold = wait_way || wait_entry;
  assign lookup = !is_clear && !is_purge && !hold && !hit_replay;

  assign way_hit = lookup && match.hit;
  assign entry_hit = lookup && !match.hit && vic.hit;
  assign miss = lookup && !match.hit && !vic.hit;

  // Victim hit: promotion, update in place or drop. A swap would move the
  // PLRU way into the victim directory, so while it is disabled that way is
  // back-invalidated in place instead and the lookup parks.
  assign promote_free = entry_hit && new_valid && match.free_valid;
  assign promote_swap = entry_hit && new_valid && !match.free_valid && match.evict_valid &&
      victim_enable;
  assign promote_blocked = entry_hit && new_valid && !match.free_valid && match.evict_valid &&
      !victim_enable;
  assign entry_update = entry_hit && new_valid && !match.free_valid && !match.evict_valid;
  assign entry_drop = entry_hit && !new_valid;

  // Miss that allocates
  assign fill_free = miss && match.miss_allocates && match.free_valid;
  assign need_entry = miss && match.miss_allocates && !match.free_valid;
  assign demote = need_entry && match.evict_valid;
  assign straight = need_entry && !match.evict_valid;
  assign entry_open = victim_enable && vic.free_valid;
  assign demote_now = demote && entry_open;
  assign straight_now = straight && entry_open;

  assign start_in_place = (demote || promote_blocked) && !victim_enable && slot_free;
  assign start_candidate = need_entry && victim_enable && !vic.free_valid && vic.target_valid &&
      slot_free;
  assign target_replay = start_candidate && vic.target_taken;
  assign start_entry = start_candidate && !vic.target_taken;
  assign park = ((need_entry && !demote_now && !straight_now) || promote_blocked) && !target_replay;
  assign replay = hit_replay || target_replay;

  // A way left free takes a victim entry of the set, unless it is kept for a
  // parked tracker
  assign way_freed = (way_hit && !new_valid) || (clear_way && !clear_info.owner_valid);
  assign refill = way_freed && vic.refill_valid;

  // ==========================================================================
  // Row
  // ==========================================================================

  logic               way_write;
  logic               way_touch;
  logic   [WAY_W-1:0] way_index;
  entry_t             way_entry;
  entry_t             evicted_entry;
  entry_t             refill_way_entry;
  line_t              evicted_line;

  assign evicted_entry = row.entries[match.evict_way];
  assign evicted_line = {evicted_entry.tag, set};

  assign refill_way_entry.tag = line_tag(refill_entry.line);
  assign refill_way_entry.fmt = refill_entry.fmt;
  assign refill_way_entry.sharers = refill_entry.sharers;

  always_comb begin
    way_write = 1'b1;
    way_index = match.way;
    way_entry = new_entry;
    if (refill) begin
      way_index = clear_way ? clear_info.loc.index[WAY_W-1:0] : match.way;
      way_entry = refill_way_entry;
    end else if (clear_way) begin
      way_index = clear_info.loc.index[WAY_W-1:0];
      way_entry = row.entries[clear_info.loc.index[WAY_W-1:0]];
      way_entry.fmt = FMT_INV;
      way_entry.sharers = '0;
    end else if (way_hit) begin
      way_index = match.way;
    end else if (promote_free || fill_free) begin
      way_index = match.free_way;
    end else if (promote_swap || demote_now) begin
      way_index = match.evict_way;
    end else begin
      way_write = 1'b0;
    end
  end

  // Only a way left holding a line is touched
  assign way_touch = way_write && (refill || (!clear_way && !(way_hit && !new_valid)));

  logic [PLRU_W-1:0] plru_next;
  logic              unused_victim_valid;
  logic [ WAY_W-1:0] unused_victim_way;

  mhn_plru_tree #(
      .N(NUM_WAYS)
  ) u_plru (
      .plru_state  (row.plru),
      .eligible    ('1),
      .victim_valid(unused_victim_valid),
      .victim_way  (unused_victim_way),
      .touch_enable(way_touch),
      .touch_way   (way_index),
      .plru_next   (plru_next)
  );

  dir_data_row_t lookup_row;
  dir_data_row_t purge_row;

  always_comb begin
    lookup_row      = row;
    lookup_row.plru = plru_next;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (way_write && (way_index == WAY_W'(way))) begin
        lookup_row.entries[way] = way_entry;
      end
    end
  end

  assign new_row = is_purge ? purge_row : lookup_row;

  // ==========================================================================
  // Victim entry
  // ==========================================================================

  vic_entry_t new_vic_entry;
  vic_entry_t demoted_entry;

  assign new_vic_entry.vstate  = VIC_VALID;
  assign new_vic_entry.line    = op.line;
  assign new_vic_entry.fmt     = flow.next.fmt;
  assign new_vic_entry.sharers = flow.next.sharers;

  assign demoted_entry.vstate  = VIC_VALID;
  assign demoted_entry.line    = evicted_line;
  assign demoted_entry.fmt     = evicted_entry.fmt;
  assign demoted_entry.sharers = evicted_entry.sharers;

  vic_commit_t lookup_commit;
  vic_commit_t purge_commit;

  assign vic_commit = is_purge ? purge_commit : lookup_commit;

  always_comb begin
    lookup_commit           = '0;
    lookup_commit.write     = 1'b1;
    lookup_commit.index     = vic.hit_index;
    lookup_commit.entry     = '0;
    lookup_commit.keep_line = 1'b0;
    lookup_commit.touch     = 1'b0;
    if (refill) begin
      lookup_commit.index = vic.refill_index;
    end else if (clear_entry) begin
      lookup_commit.index = clear_info.loc.index[VIC_W-1:0];
    end else if (promote_free || entry_drop) begin
      lookup_commit.index = vic.hit_index;
    end else if (promote_swap) begin
      lookup_commit.index = vic.hit_index;
      lookup_commit.entry = demoted_entry;
      lookup_commit.touch = 1'b1;
    end else if (entry_update) begin
      lookup_commit.index     = vic.hit_index;
      lookup_commit.entry     = new_vic_entry;
      lookup_commit.keep_line = 1'b1;
      lookup_commit.touch     = 1'b1;
    end else if (demote_now) begin
      lookup_commit.index = vic.free_index;
      lookup_commit.entry = demoted_entry;
      lookup_commit.touch = 1'b1;
    end else if (straight_now) begin
      lookup_commit.index = vic.free_index;
      lookup_commit.entry = new_vic_entry;
      lookup_commit.touch = 1'b1;
    end else if (start_entry) begin
      lookup_commit.index        = vic.target_index;
      lookup_commit.entry        = binv_entry;
      lookup_commit.entry.vstate = VIC_DRAINING;
      lookup_commit.keep_line    = 1'b1;
    end else begin
      lookup_commit.write = 1'b0;
    end
  end

  // ==========================================================================
  // Purge
  // ==========================================================================

  // A way pinned by a back-invalidation in place is left alone, because that
  // back-invalidation removes every copy. The refill entry moves in its
  // purged form, and only when the purge leaves it valid.
  state_t                purged_states    [NUM_WAYS];
  logic   [NUM_WAYS-1:0] freed_ways;
  logic   [   WAY_W-1:0] purge_refill_way;
  state_t                purged_refill;
  logic                  purge_refill;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_purge
    state_t old_state;

    assign old_state = {row.entries[way].fmt, row.entries[way].sharers};
    assign purged_states[way] = pinned_ways[way] ? old_state : shr_remove(old_state, purge_core);
    assign freed_ways[way] = (old_state.fmt != FMT_INV) && (purged_states[way].fmt == FMT_INV) &&
        !locked_ways[way];
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    purge_refill_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (freed_ways[way] && !seen) begin
        purge_refill_way = WAY_W'(way);
      end
      seen = seen | freed_ways[way];
    end
  end

  assign purged_refill = shr_remove({refill_entry.fmt, refill_entry.sharers}, purge_core);
  assign purge_refill  = (freed_ways != '0) && vic.refill_valid && (purged_refill.fmt != FMT_INV);

  logic [PLRU_W-1:0] purge_plru_next;
  logic              unused_purge_victim_valid;
  logic [ WAY_W-1:0] unused_purge_victim_way;

  mhn_plru_tree #(
      .N(NUM_WAYS)
  ) u_purge_plru (
      .plru_state  (row.plru),
      .eligible    ('1),
      .victim_valid(unused_purge_victim_valid),
      .victim_way  (unused_purge_victim_way),
      .touch_enable(purge_refill),
      .touch_way   (purge_refill_way),
      .plru_next   (purge_plru_next)
  );

  always_comb begin
    purge_row      = row;
    purge_row.plru = purge_plru_next;
    for (int way = 0; way < NUM_WAYS; way++) begin
      purge_row.entries[way].fmt     = purged_states[way].fmt;
      purge_row.entries[way].sharers = purged_states[way].sharers;
      if (purge_refill && (purge_refill_way == WAY_W'(way))) begin
        purge_row.entries[way].tag     = line_tag(refill_entry.line);
        purge_row.entries[way].fmt     = purged_refill.fmt;
        purge_row.entries[way].sharers = purged_refill.sharers;
      end
    end
  end

  always_comb begin
    purge_commit       = '0;
    purge_commit.write = purge_refill;
    purge_commit.index = vic.refill_index;
  end

  assign vic_purge.valid = is_purge;
  assign vic_purge.set = set;
  assign vic_purge.core = purge_core;

  // ==========================================================================
  // Back-invalidation start
  // ==========================================================================

  assign binv_start_valid = start_in_place || start_entry;

  always_comb begin
    binv_start             = '0;
    binv_start.slot        = free_slot;
    binv_start.in_place    = start_in_place;
    binv_start.loc.valid   = 1'b1;
    binv_start.owner_valid = 1'b1;
    binv_start.owner       = op.trk;
    binv_start.owner_ack   = op.client_ack;
    if (start_in_place) begin
      binv_start.loc.in_vic = 1'b0;
      binv_start.loc.index  = $bits(binv_start.loc.index)'(match.evict_way);
      binv_start.line       = evicted_line;
      binv_start.state      = {evicted_entry.fmt, evicted_entry.sharers};
    end else begin
      binv_start.loc.in_vic = 1'b1;
      binv_start.loc.index  = $bits(binv_start.loc.index)'(vic.target_index);
      binv_start.line       = binv_entry.line;
      binv_start.state      = {binv_entry.fmt, binv_entry.sharers};
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  // A parked, waiting or replayed lookup writes only a row that the second
  // pass corrected
  assign row_write = !(park || hold || replay) || corrected;

  always_comb begin
    rsp             = '0;
    rsp.trk         = op.trk;
    rsp.hit         = match.hit || vic.hit;
    rsp.vic_hit     = !match.hit && vic.hit;
    rsp.prior       = match.prior;
    rsp.flow        = flow;
    rsp.loc.valid   = 1'b0;
    rsp.loc.in_vic  = 1'b0;
    rsp.loc.index   = '0;
    rsp.slot        = '0;
    rsp.binv_owner  = 1'b0;
    rsp.owner_valid = 1'b0;
    rsp.client_ack  = op.client_ack;
    if (is_clear) begin
      rsp.result      = DIR_RES_CLEARED;
      rsp.loc         = clear_info.loc;
      rsp.slot        = clear_info.slot;
      rsp.owner_valid = clear_info.owner_valid;
    end else if (replay) begin
      rsp.result = DIR_RES_REPLAY;
    end else if (hold) begin
      rsp.result = DIR_RES_WAIT;
      rsp.slot   = wait_way ? match.pin_slot : vic.drain_slot;
    end else if (park) begin
      rsp.result     = DIR_RES_PARK;
      rsp.binv_owner = binv_start_valid;
      rsp.slot       = free_slot;
    end else begin
      rsp.result    = DIR_RES_DONE;
      rsp.loc.valid = new_valid;
      if (entry_update || straight_now) begin
        rsp.loc.in_vic = 1'b1;
        rsp.loc.index  = $bits(rsp.loc.index)'(straight_now ? vic.free_index : vic.hit_index);
      end else begin
        rsp.loc.index = $bits(rsp.loc.index)'(way_index);
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  assign count_vic_hit    = entry_hit && !promote_blocked && (op.op == DIR_OP_LOOKUP);
  assign count_binv_ovf   = start_entry;
  assign count_binv_other = start_in_place;

  logic unused_vstate;
  assign unused_vstate = ^{binv_entry.vstate, refill_entry.vstate};

endmodule
