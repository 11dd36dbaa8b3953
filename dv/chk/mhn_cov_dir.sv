// ============================================================================
// mhn_cov_dir.sv : Directory cover points
// ============================================================================

module mhn_cov_dir
  import mhn_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Response to the trackers
    input logic         dir_trk_rsp_valid,
    input dir_trk_rsp_t dir_trk_rsp,

    // D3 operation and its decision
    input logic                           valid_d3,
    input dir_stage_op_t                  op_d3,
    input logic                           purge_d3,
    input logic          [  PLRU_W-1:0] plru_d3,
    input logic          [NUM_WAYS-1:0] locked_ways_d3,
    input logic          [NUM_WAYS-1:0] pinned_ways_d3,
    input logic          [NUM_WAYS-1:0] bad_ways_d3,
    input logic                           promote_free,
    input logic                           promote_swap,
    input logic                           promote_blocked,
    input logic                           entry_update,
    input logic                           entry_drop,
    input logic                           fill_free,
    input logic                           demote_now,
    input logic                           straight_now,
    input logic                           start_in_place,
    input logic                           start_entry,
    input logic                           wait_way,
    input logic                           wait_entry,
    input logic                           refill,

    // Victim entries, back-invalidation slots and locks
    input vic_entry_t                     entry_q      [NUM_VIC],
    input logic          [NUM_BINV-1:0] binv_dir_busy,
    input trk_lock_t                      trk_dir_lock [NUM_LOCK]
);

  localparam int PromotionWindow = 8;

  // ==========================================================================
  // Format transitions of lookups
  // ==========================================================================

  logic lookup_done;

  assign lookup_done = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
      valid_d3 && (op_d3.op == DIR_OP_LOOKUP);

`define MHN_COV_FMT(label, from, to) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) \
      lookup_done && (dir_trk_rsp.prior.fmt == from) && (dir_trk_rsp.flow.next.fmt == to));

  `MHN_COV_FMT(c_fmt_inv_ex, FMT_INV, FMT_EX)
  `MHN_COV_FMT(c_fmt_inv_inv, FMT_INV, FMT_INV)
  `MHN_COV_FMT(c_fmt_ex_ex, FMT_EX, FMT_EX)
  `MHN_COV_FMT(c_fmt_ex_sh2, FMT_EX, FMT_SH2)
  `MHN_COV_FMT(c_fmt_ex_inv, FMT_EX, FMT_INV)
  `MHN_COV_FMT(c_fmt_sh1_sh2, FMT_SH1, FMT_SH2)
  `MHN_COV_FMT(c_fmt_sh1_ex, FMT_SH1, FMT_EX)
  `MHN_COV_FMT(c_fmt_sh1_inv, FMT_SH1, FMT_INV)
  `MHN_COV_FMT(c_fmt_sh2_sh3, FMT_SH2, FMT_SH3)
  `MHN_COV_FMT(c_fmt_sh2_sh1, FMT_SH2, FMT_SH1)
  `MHN_COV_FMT(c_fmt_sh2_ex, FMT_SH2, FMT_EX)
  `MHN_COV_FMT(c_fmt_sh2_inv, FMT_SH2, FMT_INV)
  `MHN_COV_FMT(c_fmt_sh3_coarse, FMT_SH3, FMT_COARSE)
  `MHN_COV_FMT(c_fmt_sh3_sh2, FMT_SH3, FMT_SH2)
  `MHN_COV_FMT(c_fmt_sh3_ex, FMT_SH3, FMT_EX)
  `MHN_COV_FMT(c_fmt_sh3_inv, FMT_SH3, FMT_INV)
  `MHN_COV_FMT(c_fmt_coarse_coarse, FMT_COARSE, FMT_COARSE)
  `MHN_COV_FMT(c_fmt_coarse_ex, FMT_COARSE, FMT_EX)
  `MHN_COV_FMT(c_fmt_coarse_inv, FMT_COARSE, FMT_INV)

`undef MHN_COV_FMT

  // ==========================================================================
  // Responses
  // ==========================================================================

`define MHN_COV_RESULT(label, kind) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) \
      dir_trk_rsp_valid && (dir_trk_rsp.result == kind));

  `MHN_COV_RESULT(c_result_done, DIR_RES_DONE)
  `MHN_COV_RESULT(c_result_park, DIR_RES_PARK)
  `MHN_COV_RESULT(c_result_wait, DIR_RES_WAIT)
  `MHN_COV_RESULT(c_result_cleared, DIR_RES_CLEARED)

`undef MHN_COV_RESULT

  // ==========================================================================
  // Victim directory decisions
  // ==========================================================================

  logic [WAY_W-1:0] plru_way;
  logic             plru_valid;
  logic [ PLRU_W-1:0] plru_unused;
  logic             plru_way_locked;

  // Way that the set's PLRU names when no way is excluded
  mhn_plru_tree #(
      .N(NUM_WAYS)
  ) u_plru (
      .plru_state  (plru_d3),
      .eligible    ('1),
      .victim_valid(plru_valid),
      .victim_way  (plru_way),
      .touch_enable(1'b0),
      .touch_way   ('0),
      .plru_next   (plru_unused)
  );

  assign plru_way_locked = plru_valid && locked_ways_d3[plru_way];

`define MHN_COV_D3(label, condition) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d3 && (condition));

  `MHN_COV_D3(c_promote_free, promote_free)
  `MHN_COV_D3(c_promote_swap, promote_swap)
  `MHN_COV_D3(c_promote_blocked, promote_blocked)
  `MHN_COV_D3(c_promote_in_place, entry_update)
  `MHN_COV_D3(c_promote_plru_locked, (promote_swap || entry_update) && plru_way_locked)
  `MHN_COV_D3(c_promote_all_locked, entry_update && (&locked_ways_d3))
  `MHN_COV_D3(c_entry_drop, entry_drop)
  `MHN_COV_D3(c_fill_free_way, fill_free)
  `MHN_COV_D3(c_demote, demote_now)
  `MHN_COV_D3(c_straight_to_entry, straight_now)
  `MHN_COV_D3(c_binv_in_place, start_in_place)
  `MHN_COV_D3(c_binv_entry, start_entry)
  `MHN_COV_D3(c_wait_pinned_way, wait_way)
  `MHN_COV_D3(c_wait_draining_entry, wait_entry)
  `MHN_COV_D3(c_refill_way, refill)
  `MHN_COV_D3(c_reinstall, op_d3.op == DIR_OP_REINSTALL)
  `MHN_COV_D3(c_purge, purge_d3)
  `MHN_COV_D3(c_clean_unique_coarse,
              (op_d3.op == DIR_OP_LOOKUP) && (info_lookup(op_d3.info).opcode == REQ_CLEAN_UNIQUE) &&
              dir_trk_rsp.hit && (dir_trk_rsp.prior.fmt == FMT_COARSE))

  // ==========================================================================
  // Errors with transactions in flight
  // ==========================================================================

  `MHN_COV_D3(c_uncorrectable_set_busy, (bad_ways_d3 != '0) &&
              ((locked_ways_d3 != '0) || (pinned_ways_d3 != '0)))
  `MHN_COV_D3(c_uncorrectable_locked_way, (bad_ways_d3 & locked_ways_d3) != '0)

`undef MHN_COV_D3

  // ==========================================================================
  // Back-invalidation and a full victim directory
  // ==========================================================================

  logic vic_full;
  logic vic_all_draining;
  int   busy_slots;

  always_comb begin
    vic_full         = 1'b1;
    vic_all_draining = 1'b1;
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_full         = vic_full && (entry_q[index].vstate != VIC_FREE);
      vic_all_draining = vic_all_draining && (entry_q[index].vstate == VIC_DRAINING);
    end
    busy_slots = 0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      busy_slots += int'(binv_dir_busy[slot]);
    end
  end

  c_binv_two_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) busy_slots >= 2);
  c_binv_all_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) busy_slots == NUM_BINV);
  c_vic_full_all_slots :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      vic_full && (busy_slots == NUM_BINV));
  // Every entry pinned needs as many slots as entries
  c_vic_full_all_pinned :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) vic_all_draining);

  // Full victim directory with no entry that a back-invalidation can take
  logic [NUM_VIC-1:0] vic_locked;
  logic               vic_none_eligible;
  logic               lookup_parked;

  always_comb begin
    vic_locked = '0;
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (trk_dir_lock[index].loc.valid && trk_dir_lock[index].loc.in_vic) begin
        vic_locked[trk_dir_lock[index].loc.index[VIC_W-1:0]] = 1'b1;
      end
    end
    vic_none_eligible = 1'b1;
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_none_eligible = vic_none_eligible && (entry_q[index].vstate != VIC_FREE) &&
          ((entry_q[index].vstate == VIC_DRAINING) || vic_locked[index]);
    end
  end

  assign lookup_parked = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_PARK) &&
      valid_d3 && (op_d3.op == DIR_OP_LOOKUP);

  c_vic_full_pinned_or_locked :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      vic_none_eligible && lookup_parked);

  // ==========================================================================
  // Purge against a promotion of the same set
  // ==========================================================================

  logic     promotion;
  set_idx_t promotion_set;
  int       promotion_age;
  set_idx_t purge_set;
  int       purge_age;

  assign promotion = valid_d3 && (promote_free || promote_swap || entry_update);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promotion_set <= '0;
      promotion_age <= PromotionWindow;
      purge_set     <= '0;
      purge_age     <= PromotionWindow;
    end else begin
      if (promotion) begin
        promotion_set <= line_set(op_d3.line);
        promotion_age <= 0;
      end else if (promotion_age < PromotionWindow) begin
        promotion_age <= promotion_age + 1;
      end
      if (purge_d3) begin
        purge_set <= line_set(op_d3.line);
        purge_age <= 0;
      end else if (purge_age < PromotionWindow) begin
        purge_age <= purge_age + 1;
      end
    end
  end

  c_purge_after_promotion :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge_d3 && (promotion_age < PromotionWindow) && (promotion_set == line_set(op_d3.line)));
  c_promotion_after_purge :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      promotion && (purge_age < PromotionWindow) && (purge_set == line_set(op_d3.line)));

endmodule

bind mhn_dir mhn_cov_dir u_mhn_cov_dir (
    .clk              (clk),
    .rst_n            (rst_n),
    .dir_trk_rsp_valid(dir_trk_rsp_valid),
    .dir_trk_rsp      (dir_trk_rsp),
    .valid_d3         (valid_d3),
    .op_d3            (op_d3),
    .purge_d3         (purge_d3),
    .plru_d3          (row_d3.plru),
    .locked_ways_d3   (locked_ways_d3),
    .pinned_ways_d3   (pinned_ways_d3),
    .bad_ways_d3      (bad_ways_d3),
    .promote_free     (u_update.promote_free),
    .promote_swap     (u_update.promote_swap),
    .promote_blocked  (u_update.promote_blocked),
    .entry_update     (u_update.entry_update),
    .entry_drop       (u_update.entry_drop),
    .fill_free        (u_update.fill_free),
    .demote_now       (u_update.demote_now),
    .straight_now     (u_update.straight_now),
    .start_in_place   (u_update.start_in_place),
    .start_entry      (u_update.start_entry),
    .wait_way         (u_update.wait_way),
    .wait_entry       (u_update.wait_entry),
    .refill           (u_update.refill),
    .entry_q          (u_vic.entry_q),
    .binv_dir_busy    (binv_dir_busy),
    .trk_dir_lock     (trk_dir_lock)
);
