// ============================================================================
// mhn_haz_chk.sv : Assertions bound to mhn_haz
// ============================================================================

module mhn_haz_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     trk_haz_arrive_valid,
    input trk_idx_t                 trk_haz_arrive_trk,
    input line_t                    trk_haz_arrive_line,
    input logic                     haz_trk_chained,
    input logic                     binv_haz_start_valid,
    input binv_idx_t                binv_haz_start_slot,
    input line_t                    binv_haz_start_line,
    input logic                     binv_haz_clear_valid,
    input binv_idx_t                binv_haz_clear_slot,
    input logic      [ NUM_TRK-1:0] trk_haz_release,
    input logic      [ NUM_TRK-1:0] haz_trk_woken,
    input logic      [ NUM_TRK-1:0] entry_valid,
    input logic      [ NUM_TRK-1:0] entry_tail,
    input trk_idx_t                 entry_next          [ NUM_TRK],
    input line_t                    entry_line          [ NUM_TRK],
    input logic      [ NUM_TRK-1:0] tail_match,
    input logic      [NUM_BINV-1:0] slot_valid,
    input logic      [NUM_BINV-1:0] slot_tail,
    input trk_idx_t                 slot_next           [NUM_BINV],
    input line_t                    slot_line           [NUM_BINV],
    input logic      [NUM_BINV-1:0] slot_match
);

  logic [ NUM_TRK-1:0] tail_leaving;
  logic [ NUM_TRK-1:0] successor;
  logic [ NUM_TRK-1:0] head;
  logic [NUM_BINV-1:0] slot_head;
  logic [ NUM_TRK-1:0] head_new;
  logic [ NUM_TRK-1:0] head_new_q;
  logic                head_clash;
  logic                start_line_busy;

  always_comb begin
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      tail_leaving[entry] = entry_valid[entry] && entry_tail[entry] && trk_haz_release[entry] &&
          (entry_line[entry] == trk_haz_arrive_line);
    end
  end

  // ==========================================================================
  // Chain heads
  // ==========================================================================

  // A head is a tracker that follows nobody, or a slot with successors
  always_comb begin
    successor = '0;
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      if (entry_valid[entry] && !entry_tail[entry]) successor[entry_next[entry]] = 1'b1;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_valid[slot] && !slot_tail[slot]) successor[slot_next[slot]] = 1'b1;
    end
    head      = entry_valid & ~successor;
    slot_head = slot_valid & ~slot_tail;
  end

  // A tracker becomes head at an arrival with no chain or at its wake-up,
  // and is then compared with every other head of its line
  assign head_new = haz_trk_woken | ((trk_haz_arrive_valid && !haz_trk_chained) ?
      (NUM_TRK'(1) << trk_haz_arrive_trk) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_new_q <= '0;
    end else begin
      head_new_q <= head_new;
    end
  end

  always_comb begin
    head_clash = 1'b0;
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      if (head_new_q[entry] && entry_valid[entry]) begin
        for (int other = 0; other < NUM_TRK; other++) begin
          if (other != entry && head[other] && entry_line[other] == entry_line[entry]) begin
            head_clash = 1'b1;
          end
        end
        for (int slot = 0; slot < NUM_BINV; slot++) begin
          if (slot_head[slot] && slot_line[slot] == entry_line[entry]) head_clash = 1'b1;
        end
      end
    end
  end

  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !head_clash);

  // A slot takes a successor only while no tracker tail of its line stays
  a_slot_join_no_tracker :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid && (|slot_match) |-> haz_trk_chained);
  a_tracker_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid && (|tail_match) |=>
      ((slot_valid & ~slot_tail) & $past(
      slot_valid & slot_tail
  )) == '0);

  // ==========================================================================
  // Search
  // ==========================================================================

  a_one_tail_match :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(tail_match));
  a_one_slot_match :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(slot_match));
  a_arrive_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid |-> !entry_valid[trk_haz_arrive_trk]);

  // An arrival never joins a tracker that leaves in the same cycle
  a_no_join_leaving :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (tail_match & trk_haz_release) == '0);
  a_head_when_tail_leaves :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid && (|tail_leaving) && !(|slot_match) && !(binv_haz_start_valid &&
      binv_haz_start_line == trk_haz_arrive_line) |-> !haz_trk_chained);

  // ==========================================================================
  // Slots
  // ==========================================================================

  a_start_idle_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      binv_haz_start_valid |-> !slot_valid[binv_haz_start_slot]);
  a_clear_busy_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      binv_haz_clear_valid |-> slot_valid[binv_haz_clear_slot]);
  // Two slots never hold one line
  always_comb begin
    start_line_busy = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_valid[slot] && slot_line[slot] == binv_haz_start_line &&
          !(binv_haz_clear_valid && binv_haz_clear_slot == binv_idx_t'(slot))) begin
        start_line_busy = 1'b1;
      end
    end
  end

  a_start_line_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      binv_haz_start_valid |-> !start_line_busy);

  // ==========================================================================
  // Completion and wake-up
  // ==========================================================================

  a_release_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (trk_haz_release & ~entry_valid) == '0);
  a_woken_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (haz_trk_woken & ~entry_valid) == '0);
  a_woken_not_leaving :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (haz_trk_woken & trk_haz_release) == '0);

  // Every chain link points at a live tracker
  for (genvar entry = 0; entry < NUM_TRK; entry++) begin : gen_link
    a_next_valid :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        entry_valid[entry] && !entry_tail[entry] |-> entry_valid[entry_next[entry]]);
  end
  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_slot_link
    a_slot_next_valid :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        slot_valid[slot] && !slot_tail[slot] |-> entry_valid[slot_next[slot]]);
  end

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {haz_trk_chained, haz_trk_woken}
  ));

endmodule

bind mhn_haz mhn_haz_chk u_mhn_haz_chk (.*);
