// ============================================================================
// mhn_vic_chk.sv : Victim entry ownership assertions
// ============================================================================

module mhn_vic_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input vic_entry_t                  entry_q      [ NUM_VIC],
    input vic_commit_t                 commit,
    input logic                        valid_d1,
    input dir_stage_op_t               op_d1,
    input logic                        valid_d2,
    input dir_stage_op_t               op_d2,
    input logic                        valid_d3,
    input dir_stage_op_t               op_d3,
    input logic                        row_write_d3,
    input dir_data_row_t               new_row_d3,
    input logic          [NUM_VIC-1:0] match_d1,
    input logic                        advance_d2,
    input vic_match_t                  vic_match_d3,
    input trk_lock_t                   trk_dir_lock [NUM_LOCK],
    input logic                        claim_valid_q,
    input vic_idx_t                    claim_index_q,
    input binv_pin_t                   binv_dir_pin [NUM_BINV],
    input logic                        victim_enable,
    input vic_purge_t                  purge
);

  // ==========================================================================
  // Commit classes
  // ==========================================================================

  clear_info_t clear_d3;
  vic_entry_t  old_entry;
  logic        inserts;
  logic        frees;
  logic        drains;
  logic        swaps;
  logic        locked_by_other;
  logic        pinned_by_op_slot;

  assign clear_d3  = info_clear(op_d3.info);
  assign old_entry = entry_q[commit.index];
  assign inserts   = commit.write && (commit.entry.vstate == VIC_VALID) && !commit.keep_line;
  assign frees     = commit.write && (commit.entry.vstate == VIC_FREE);
  assign drains    = commit.write && (commit.entry.vstate == VIC_DRAINING);
  assign swaps     = inserts && (old_entry.vstate == VIC_VALID);

  // Locks of other trackers as the directory sees them in D3, with the claim
  // of the previous operation that the lock inputs do not show yet
  int own_index;

  assign own_index = !((op_d3.op == DIR_OP_LOOKUP) || (op_d3.op == DIR_OP_REINSTALL)) ? -1 :
      (op_d3.client_ack ? (NUM_TRK + int'(op_d3.trk[ACK_W-1:0])) : int'(op_d3.trk));

  always_comb begin
    locked_by_other = claim_valid_q && (claim_index_q == commit.index);
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (trk_dir_lock[index].loc.valid && trk_dir_lock[index].loc.in_vic &&
          (trk_dir_lock[index].loc.index[VIC_W-1:0] == commit.index) && (index != own_index)) begin
        locked_by_other = 1'b1;
      end
    end
  end

  always_comb begin
    pinned_by_op_slot = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv_dir_pin[slot].valid && binv_dir_pin[slot].loc.in_vic &&
          (binv_dir_pin[slot].loc.index[VIC_W-1:0] == commit.index) &&
          (BINV_W'(slot) == clear_d3.slot)) begin
        pinned_by_op_slot = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================

  a_commit_in_d3 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) commit.write |-> valid_d3);

  a_commit_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) commit.write |-> !$isunknown(
      {commit.index, commit.entry.vstate}
  ));

  // A line goes into a free entry, or into the entry that its own
  // operation promotes from (a swap)
  a_insert_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inserts |-> (old_entry.vstate == VIC_FREE) ||
      (swaps && vic_match_d3.hit && (vic_match_d3.hit_index == commit.index)));

  // An entry kept for or held by another tracker is never claimed
  a_insert_unlocked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inserts && (old_entry.vstate == VIC_FREE) |-> !locked_by_other);

  a_insert_enabled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) inserts |-> victim_enable);

  // A draining entry is changed only by the clear of its own slot
  a_draining_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      commit.write && (old_entry.vstate == VIC_DRAINING) |-> frees &&
      (op_d3.op == DIR_OP_CLEAR) && clear_d3.loc.in_vic &&
      (clear_d3.loc.index[VIC_W-1:0] == commit.index) && pinned_by_op_slot);

  a_clear_frees_draining :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      commit.write && (op_d3.op == DIR_OP_CLEAR) && clear_d3.loc.in_vic |->
      (old_entry.vstate == VIC_DRAINING));

  a_drain_valid_unlocked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      drains |-> (old_entry.vstate == VIC_VALID) && !locked_by_other && commit.keep_line &&
      (commit.entry.line == old_entry.line));

  // An operation behind, in D1 or held in D2, counts as a lock on its line
  a_drain_not_matched :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      drains |-> !(valid_d1 && (op_d1.op != DIR_OP_PURGE) && (old_entry.line == op_d1.line)) &&
      !(valid_d2 && (op_d2.op != DIR_OP_PURGE) && (old_entry.line == op_d2.line)));

  a_free_not_locked_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      frees && (old_entry.vstate == VIC_VALID) && (op_d3.op != DIR_OP_CLEAR) |->
      !locked_by_other);

  // ==========================================================================
  // Unique lines
  // ==========================================================================

  logic [NUM_VIC-1:0] duplicate;

  always_comb begin
    for (int index = 0; index < NUM_VIC; index++) begin
      duplicate[index] = 1'b0;
      for (int other = index + 1; other < NUM_VIC; other++) begin
        if ((entry_q[index].vstate != VIC_FREE) && (entry_q[other].vstate != VIC_FREE) &&
            (entry_q[index].line == entry_q[other].line)) begin
          duplicate[index] = 1'b1;
        end
      end
    end
  end

  a_lines_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) duplicate == '0);

  // The D1 match is kept as an index, so it may name one entry at most
  a_match_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d1 |-> $onehot0(match_d1));

  // ==========================================================================
  // Set and victim directory exclusive
  // ==========================================================================

  // After the commit, no entry of the written set holds a line that is
  // valid in one of its ways
  vic_entry_t next_entries[NUM_VIC];
  logic       in_both;
  set_idx_t   set_d3;

  assign set_d3 = line_set(op_d3.line);

  always_comb begin
    for (int index = 0; index < NUM_VIC; index++) begin
      next_entries[index] = entry_q[index];
    end
    if (commit.write) begin
      next_entries[commit.index] = commit.entry;
    end
    in_both = 1'b0;
    for (int index = 0; index < NUM_VIC; index++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if ((next_entries[index].vstate != VIC_FREE) && (line_set(
                next_entries[index].line
            ) == set_d3) && (new_row_d3.entries[way].fmt != FMT_INV) &&
                (new_row_d3.entries[way].tag == line_tag(
                next_entries[index].line
            ))) begin
          in_both = 1'b1;
        end
      end
    end
  end

  a_line_in_one_place :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_d3 && row_write_d3 |-> !in_both);

  // ==========================================================================
  // Purge
  // ==========================================================================

  // After a purge, no valid entry of its set lists the core. Draining
  // entries are left to their back-invalidation.
  logic     purge_valid_q;
  set_idx_t purge_set_q;
  core_id_t purge_core_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_valid_q <= 1'b0;
      purge_set_q   <= '0;
      purge_core_q  <= '0;
    end else begin
      purge_valid_q <= purge.valid;
      purge_set_q   <= purge.set;
      purge_core_q  <= purge.core;
    end
  end

  logic purge_clean;

  always_comb begin
    purge_clean = 1'b1;
    for (int index = 0; index < NUM_VIC; index++) begin
      if ((entry_q[index].vstate == VIC_VALID) && (line_set(
              entry_q[index].line
          ) == purge_set_q) && shr_lists_ptr(
              {entry_q[index].fmt, entry_q[index].sharers}, purge_core_q
          )) begin
        purge_clean = 1'b0;
      end
    end
  end

  a_purge_entries_clean :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_valid_q |-> purge_clean);
  a_purge_in_d3 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge.valid |-> valid_d3 && (op_d3.op == DIR_OP_PURGE));
  // A purge moves at most the refill entry, into a way that it freed
  a_purge_commit_frees :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge.valid && commit.write |-> frees && (old_entry.vstate == VIC_VALID) &&
      vic_match_d3.refill_valid && (commit.index == vic_match_d3.refill_index));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_purge_frees_entry :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge_valid_q && (entry_q[0].vstate == VIC_FREE) && ($past(
      entry_q[0].vstate
  ) == VIC_VALID));

  c_insert_free :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      inserts && (old_entry.vstate == VIC_FREE));
  c_swap :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) swaps);
  c_drain :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) drains);
  c_clear_entry :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) frees && (op_d3.op == DIR_OP_CLEAR));
  c_refill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      frees && vic_match_d3.refill_valid && (vic_match_d3.refill_index == commit.index) &&
      (op_d3.op != DIR_OP_CLEAR) && !vic_match_d3.hit);
  c_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d3 && !vic_match_d3.free_valid);

endmodule

bind mhn_dir mhn_vic_chk u_mhn_vic_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .entry_q      (u_vic.entry_q),
    .commit       (vic_commit),
    .valid_d1     (valid_d1),
    .op_d1        (op_d1),
    .valid_d2     (valid_d2),
    .op_d2        (op_d2),
    .valid_d3     (valid_d3),
    .op_d3        (op_d3),
    .row_write_d3 (row_write_d3),
    .new_row_d3   (new_row_d3),
    .match_d1     (u_vic.match_d1),
    .advance_d2   (advance_d2),
    .vic_match_d3 (vic_match_d3),
    .trk_dir_lock (trk_dir_lock),
    .claim_valid_q(claim_valid_q),
    .claim_index_q(claim_index_q),
    .binv_dir_pin (binv_dir_pin),
    .victim_enable(victim_enable_q),
    .purge        (vic_purge)
);
