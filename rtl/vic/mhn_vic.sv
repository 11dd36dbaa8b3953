// ============================================================================
// mhn_vic.sv : Victim directory entries, match and choices
// ============================================================================

module mhn_vic
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line of the operation behind, in D0, and the D1 compare
    input logic  behind_valid_d0,
    input line_t line_d0,
    input logic  valid_d1,
    input logic  lookup_d1,
    input line_t line_d1,

    // D2 choices
    input  logic                    load_d2,
    input  logic                    retry_d2,
    input  logic                    advance_d2,
    input  set_idx_t                set_d2,
    input  logic      [NUM_VIC-1:0] locked_entries_d2,
    input  binv_pin_t               binv_dir_pin     [NUM_BINV],
    output logic                    hit_d2,
    output state_t                  hit_state_d2,

    // D3 choices and entry reads
    output vic_match_t match_d3,
    output vic_entry_t binv_entry_d3,
    output vic_entry_t refill_entry_d3,

    // D3 commit and purge edit
    input vic_commit_t commit,
    input vic_purge_t  purge
);

  // ==========================================================================
  // Entries and PLRU
  // ==========================================================================

  vic_entry_t               entry_q          [NUM_VIC];
  logic       [NUM_VIC-2:0] plru_q;
  logic       [NUM_VIC-2:0] plru_next;

  logic       [NUM_VIC-1:0] valid_entries;
  logic       [NUM_VIC-1:0] draining_entries;
  logic       [NUM_VIC-1:0] free_entries;

  for (genvar index = 0; index < NUM_VIC; index++) begin : gen_state
    assign valid_entries[index]    = (entry_q[index].vstate == VIC_VALID);
    assign draining_entries[index] = (entry_q[index].vstate == VIC_DRAINING);
    assign free_entries[index]     = (entry_q[index].vstate == VIC_FREE);
  end

  // ==========================================================================
  // Purge edit
  // ==========================================================================

  // A purge cleans the sharer field of every valid entry of its set. An entry
  // left with no pointer becomes free. Draining entries are left to their
  // back-invalidation.
  vic_entry_t purged_entries[NUM_VIC];

  for (genvar index = 0; index < NUM_VIC; index++) begin : gen_purge
    state_t kept_state;
    logic   purge_entry;

    assign kept_state = shr_remove({entry_q[index].fmt, entry_q[index].sharers}, purge.core);
    assign purge_entry = purge.valid && valid_entries[index] && (line_set(
        entry_q[index].line
    ) == purge.set);

    always_comb begin
      purged_entries[index] = entry_q[index];
      if (purge_entry) begin
        if (kept_state.fmt == FMT_INV) begin
          purged_entries[index] = '0;
        end else begin
          purged_entries[index].fmt     = kept_state.fmt;
          purged_entries[index].sharers = kept_state.sharers;
        end
      end
    end
  end

  // The commit of the same operation goes last, so a refill that moves an
  // entry into a way frees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_VIC; index++) begin
        entry_q[index] <= '0;
      end
      plru_q <= '0;
    end else begin
      for (int index = 0; index < NUM_VIC; index++) begin
        entry_q[index] <= purged_entries[index];
      end
      if (commit.write) begin
        entry_q[commit.index] <= commit.entry;
      end
      plru_q <= plru_next;
    end
  end

  // ==========================================================================
  // D1 compare
  // ==========================================================================

  logic     [NUM_VIC-1:0] match_d1;
  logic                   match_valid_d1;
  vic_idx_t               match_index_d1;
  logic                   match_valid_q;
  vic_idx_t               match_index_q;
  logic                   match_valid_d2;

  for (genvar index = 0; index < NUM_VIC; index++) begin : gen_compare
    assign match_d1[index] = lookup_d1 && !free_entries[index] && (entry_q[index].line == line_d1);
  end

  // The operation ahead commits in the cycle of this compare. A commit that
  // writes another line into an entry drops that entry from the match, which
  // is restored in the first D2 cycle so that a second pass keeps it. The
  // same registers give the D3 check the commit made during D2.
  logic     dropped_valid_q;
  vic_idx_t dropped_index_q;
  logic     written_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid_q <= 1'b0;
      dropped_index_q <= '0;
    end else begin
      dropped_valid_q <= commit.write && !commit.keep_line;
      dropped_index_q <= commit.index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= commit.write;
    end
  end

  // No two entries that are not free hold one line, so the match is kept as
  // an index
  always_comb begin
    match_index_d1 = '0;
    for (int index = 0; index < NUM_VIC; index++) begin
      match_index_d1 = match_index_d1 | ({VIC_W{match_d1[index]}} & VIC_W'(index));
    end
  end

  assign match_valid_d1 = |match_d1;
  assign match_valid_d2 = match_valid_q && !(dropped_valid_q && (dropped_index_q == match_index_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
      match_index_q <= '0;
    end else if (load_d2) begin
      match_valid_q <= match_valid_d1;
      match_index_q <= match_index_d1;
    end else if (retry_d2) begin
      match_valid_q <= match_valid_d2;
    end
  end

  // ==========================================================================
  // D2: hit
  // ==========================================================================

  vic_idx_t hit_index;
  logic     hit_draining;

  assign hit_index    = match_index_q;
  assign hit_d2       = match_valid_d2 && !free_entries[hit_index];
  assign hit_draining = hit_d2 && draining_entries[hit_index];
  assign hit_state_d2 = hit_d2 ? {entry_q[hit_index].fmt, entry_q[hit_index].sharers} : '0;

  // Slot that drains the hit entry
  binv_idx_t drain_slot;

  always_comb begin
    drain_slot = '0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv_dir_pin[slot].valid && binv_dir_pin[slot].loc.in_vic && hit_d2 &&
          (binv_dir_pin[slot].loc.index[VIC_W-1:0] == hit_index)) begin
        drain_slot = BINV_W'(slot);
      end
    end
  end

  // ==========================================================================
  // D2: free entry, refill entry and back-invalidation target
  // ==========================================================================

  function automatic vic_idx_t lowest_entry(logic [NUM_VIC-1:0] entries);
    vic_idx_t index;
    index = '0;
    for (int scan = NUM_VIC - 1; scan >= 0; scan--) begin
      if (entries[scan]) begin
        index = VIC_W'(scan);
      end
    end
    return index;
  endfunction

  function automatic logic [NUM_VIC-1:0] without_lowest(logic [NUM_VIC-1:0] entries);
    return entries & (entries - 1'b1);
  endfunction

  logic     [NUM_VIC-1:0] open_entries;
  logic     [NUM_VIC-1:0] open_rest;
  logic     [NUM_VIC-1:0] refill_entries;
  logic     [NUM_VIC-1:0] refill_rest;
  logic     [NUM_VIC-1:0] eligible_entries;
  logic                   target_valid;
  vic_idx_t               target_index;

  for (genvar index = 0; index < NUM_VIC; index++) begin : gen_choice
    assign refill_entries[index] = valid_entries[index] && !locked_entries_d2[index] && (line_set(
        entry_q[index].line
    ) == set_d2);
  end

  // The operation behind will be in D1 or D2 when this one decides, so an
  // entry that holds its line counts as locked for the target. It is in D0
  // now, or in D1 when this one is on its second pass.
  logic [NUM_VIC-1:0] behind_entries;

  for (genvar index = 0; index < NUM_VIC; index++) begin : gen_behind
    assign behind_entries[index] = (behind_valid_d0 && !free_entries[index] &&
                                    (entry_q[index].line == line_d0)) ||
        (valid_d1 && match_d1[index]);
  end

  assign open_entries     = free_entries & ~locked_entries_d2;
  assign open_rest        = without_lowest(open_entries);
  assign refill_rest      = without_lowest(refill_entries);
  assign eligible_entries = valid_entries & ~locked_entries_d2 & ~behind_entries;

  mhn_plru_tree #(
      .N(NUM_VIC)
  ) u_plru (
      .plru_state  (plru_q),
      .eligible    (eligible_entries),
      .victim_valid(target_valid),
      .victim_way  (target_index),
      .touch_enable(commit.touch),
      .touch_way   (commit.index),
      .plru_next   (plru_next)
  );

  // Second candidates, for a first one that the commit ahead takes
  logic       second_free_valid_d3;
  vic_idx_t   second_free_index_d3;
  logic       second_refill_valid_d3;
  vic_idx_t   second_refill_index_d3;
  vic_match_t choice_d3;

  always_ff @(posedge clk) begin
    if (advance_d2) begin
      choice_d3.hit          <= hit_d2;
      choice_d3.draining     <= hit_draining;
      choice_d3.hit_index    <= hit_index;
      choice_d3.drain_slot   <= drain_slot;
      choice_d3.free_valid   <= |open_entries;
      choice_d3.free_index   <= lowest_entry(open_entries);
      choice_d3.refill_valid <= |refill_entries;
      choice_d3.refill_index <= lowest_entry(refill_entries);
      choice_d3.target_valid <= target_valid;
      choice_d3.target_index <= target_index;
      choice_d3.hit_taken    <= 1'b0;
      choice_d3.target_taken <= 1'b0;
      second_free_valid_d3   <= |open_rest;
      second_free_index_d3   <= lowest_entry(open_rest);
      second_refill_valid_d3 <= |refill_rest;
      second_refill_index_d3 <= lowest_entry(refill_rest);
    end
  end

  // ==========================================================================
  // D3: check against the commit made during D2
  // ==========================================================================

  // The commit of the operation ahead, registered at the end of this one's
  // D2, writes one entry. A purge ahead edits entries of its own set, which
  // can only be a target here, and a target that it freed is caught by its
  // state.
  logic free_taken;
  logic refill_taken;

  assign free_taken   = written_valid_q && (dropped_index_q == choice_d3.free_index);
  assign refill_taken = written_valid_q && (dropped_index_q == choice_d3.refill_index);

  always_comb begin
    match_d3 = choice_d3;
    match_d3.hit_taken = choice_d3.hit && written_valid_q &&
        (dropped_index_q == choice_d3.hit_index);
    match_d3.target_taken = choice_d3.target_valid &&
        ((written_valid_q && (dropped_index_q == choice_d3.target_index)) ||
         (entry_q[choice_d3.target_index].vstate != VIC_VALID));
    if (choice_d3.free_valid && free_taken) begin
      match_d3.free_valid = second_free_valid_d3;
      match_d3.free_index = second_free_index_d3;
    end
    if (choice_d3.refill_valid && refill_taken) begin
      match_d3.refill_valid = second_refill_valid_d3;
      match_d3.refill_index = second_refill_index_d3;
    end
  end

  // ==========================================================================
  // D3 entry reads
  // ==========================================================================

  assign binv_entry_d3   = entry_q[match_d3.target_index];
  assign refill_entry_d3 = entry_q[match_d3.refill_index];

endmodule
