// ============================================================================
// mhn_fifo_chk.sv : Assertions bound to every mhn_fifo
// ============================================================================

module mhn_fifo_chk #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Occupancy
  a_count_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count <= COUNT_WIDTH'(DEPTH));
  a_ready_from_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> push_ready == (count != COUNT_WIDTH'(DEPTH)));
  a_not_ready_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !push_ready);
  a_valid_from_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pop_valid == (count != '0));
  a_count_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_WIDTH'($past(
      push_fire
  )) - COUNT_WIDTH'($past(
      pop_fire
  )));

  // Output held until taken
  a_pop_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ));

  // Nothing unknown on control outputs
  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown({push_ready, pop_valid, count}));

endmodule

bind mhn_fifo mhn_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_mhn_fifo_chk (.*);
