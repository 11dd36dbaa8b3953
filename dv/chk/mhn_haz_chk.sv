// ============================================================================
// mhn_haz_chk.sv : Assertions bound to mhn_haz
// ============================================================================

module mhn_haz_chk
  import mhn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   trk_haz_arrive_valid,
    input trk_idx_t               trk_haz_arrive_trk,
    input line_t                  trk_haz_arrive_line,
    input logic                   haz_trk_chained,
    input logic     [NUM_TRK-1:0] trk_haz_release,
    input logic     [NUM_TRK-1:0] haz_trk_woken,
    input logic     [NUM_TRK-1:0] entry_valid,
    input logic     [NUM_TRK-1:0] entry_tail,
    input trk_idx_t               entry_next          [NUM_TRK],
    input line_t                  entry_line          [NUM_TRK],
    input logic     [NUM_TRK-1:0] tail_match
);

  logic [NUM_TRK-1:0] tail_leaving;

  always_comb begin
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      tail_leaving[entry] = entry_valid[entry] && entry_tail[entry] && trk_haz_release[entry] &&
          (entry_line[entry] == trk_haz_arrive_line);
    end
  end

  // Search
  a_one_tail_match :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(tail_match));
  a_arrive_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid |-> !entry_valid[trk_haz_arrive_trk]);

  // An arrival never joins a tracker that leaves in the same cycle
  a_no_join_leaving :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (tail_match & trk_haz_release) == '0);
  a_head_when_tail_leaves :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_haz_arrive_valid && (|tail_leaving) |-> !haz_trk_chained);

  // Completion and wake-up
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

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {haz_trk_chained, haz_trk_woken}
  ));

endmodule

bind mhn_haz mhn_haz_chk u_mhn_haz_chk (.*);
