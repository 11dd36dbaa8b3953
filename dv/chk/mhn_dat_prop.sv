// ============================================================================
// mhn_dat_prop.sv : Ownership properties of the data buffer lines
// ============================================================================

module mhn_dat_prop
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SEND_COUNT_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    alloc_fire,
    input logic                    dat_trk_alloc_ready,
    input logic [    DATBUF_W-1:0] dat_trk_alloc_line,
    input logic                    trk_dat_free_valid,
    input logic [    DATBUF_W-1:0] trk_dat_free_line,
    input logic                    wq_push,
    input logic [    DATBUF_W-1:0] wq_push_line,
    input logic [  NUM_DATBUF-1:0] line_owned,
    input logic [SEND_COUNT_W-1:0] line_sends         [NUM_DATBUF],
    input logic [  NUM_DATBUF-1:0] write_pending,
    input logic [  NUM_DATBUF-1:0] event_pending_next
);

  // ==========================================================================
  // Ownership
  // ==========================================================================

  // A line is reserved for one owner at a time, and only once its sends and
  // its memory write are out. Only its owner gives it up.
  a_alloc_unowned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      alloc_fire |-> !line_owned[dat_trk_alloc_line] &&
      (line_sends[dat_trk_alloc_line] == '0) && !write_pending[dat_trk_alloc_line]);

  a_free_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_free_valid |-> line_owned[trk_dat_free_line]);

  // One memory write per buffer line at a time
  a_one_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wq_push |-> !write_pending[wq_push_line]);

  // No leak: while a line is idle and no event was due on it in the cycle
  // before, a line is offered
  logic [NUM_DATBUF-1:0] idle;
  logic [NUM_DATBUF-1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= ~event_pending_next;
    end
  end

  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      idle[line] = !line_owned[line] && (line_sends[line] == '0) && !write_pending[line];
    end
  end

  a_no_leak :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ((idle & quiet_q) != '0) |-> dat_trk_alloc_ready);

endmodule

bind mhn_dat_lines mhn_dat_prop #(.SEND_COUNT_W(SEND_COUNT_W)) u_mhn_dat_prop (.*);
