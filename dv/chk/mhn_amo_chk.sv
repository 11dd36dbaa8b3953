// ============================================================================
// mhn_amo_chk.sv : Assertions bound to mhn_amo
// ============================================================================

module mhn_amo_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input req_op_e                          in_opcode,
    input amo_size_t                        in_size,
    input amo_op_e                          in_amo_op,
    input beat_ofs_t                        in_offset,
    input logic      [    AMO_WINDOW_W-1:0] in_old_data,
    input logic      [            BE_W-1:0] in_operand_be,
    input logic                             out_valid,
    input logic      [    AMO_WINDOW_W-1:0] out_new_data,
    input logic      [    AMO_WINDOW_W-1:0] out_old_data,
    input logic      [AMO_WINDOW_BYTES-1:0] out_old_be,
    input logic                             out_match
);

  localparam int Latency = 2;

  // Legal atomic sizes and natural alignment
  function automatic logic size_legal(req_op_e opcode, amo_size_t size);
    if (opcode == REQ_ATOMIC_COMPARE) begin
      return (size >= 3'd1) && (size <= 3'd4);
    end
    return size <= 3'd3;
  endfunction

  function automatic logic aligned(amo_size_t size, beat_ofs_t offset);
    beat_ofs_t low_bits;
    low_bits = beat_ofs_t'((32'd1 << size) - 32'd1);
    return (offset & low_bits) == '0;
  endfunction

  // Byte enables of 2^size bytes at the offset within the window, and their bit mask
  function automatic logic [AMO_WINDOW_BYTES-1:0] addressed(amo_size_t size, beat_ofs_t offset);
    logic [AMO_WINDOW_BYTES-1:0] bytes;
    int                          first;
    first = int'(offset) & (AMO_WINDOW_BYTES - 1);
    for (int b = 0; b < AMO_WINDOW_BYTES; b++) begin
      bytes[b] = (b >= first) && (b < first + (1 << size));
    end
    return bytes;
  endfunction

  function automatic logic [AMO_WINDOW_W-1:0] bit_mask(logic [AMO_WINDOW_BYTES-1:0] bytes);
    logic [AMO_WINDOW_W-1:0] bits;
    for (int b = 0; b < AMO_WINDOW_BYTES; b++) begin
      bits[b*8+:8] = {8{bytes[b]}};
    end
    return bits;
  endfunction

  // Inputs of the operation now at the outputs
  req_op_e                      stage_opcode;
  amo_size_t                    stage_size;
  beat_ofs_t                    stage_offset;
  logic      [AMO_WINDOW_W-1:0] stage_old_data;
  req_op_e                      past_opcode;
  amo_size_t                    past_size;
  beat_ofs_t                    past_offset;
  logic      [AMO_WINDOW_W-1:0] past_old_data;
  logic      [AMO_WINDOW_W-1:0] out_bits;

  always_ff @(posedge clk) begin
    stage_opcode   <= in_opcode;
    stage_size     <= in_size;
    stage_offset   <= in_offset;
    stage_old_data <= in_old_data;
    past_opcode    <= stage_opcode;
    past_size      <= stage_size;
    past_offset    <= stage_offset;
    past_old_data  <= stage_old_data;
  end

  assign out_bits = bit_mask(out_old_be);

  // ==========================================================================
  // Input rules
  // ==========================================================================

  a_in_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(in_valid));
  a_in_fields_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid |-> !$isunknown(
      {in_opcode, in_size, in_offset, in_operand_be}
  ));
  a_in_amo_op_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_valid && (in_opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD}) |-> !$isunknown(
      in_amo_op
  ));
  a_in_atomic :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid |-> op_is_atomic(
      in_opcode
  ));
  a_in_size :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid |-> size_legal(
      in_opcode, in_size
  ));
  a_in_aligned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) in_valid |-> aligned(
      in_size, in_offset
  ));

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  a_out_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(out_valid));
  a_out_valid_low_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !out_valid);
  // A reset pulse can fall between two edges, so the latency check restarts
  // from a count that the reset clears at once
  logic [1:0] edges_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= '0;
    end else if (edges_since_reset != 2'(Latency)) begin
      edges_since_reset <= edges_since_reset + 2'd1;
    end
  end

  a_out_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (edges_since_reset == 2'(Latency)) |-> out_valid == $past(
      in_valid, Latency
  ));

  // ==========================================================================
  // Result invariants
  // ==========================================================================

  a_out_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid |-> !$isunknown(
      {out_match, out_old_be, out_new_data, out_old_data}
  ));
  a_out_be :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid |-> out_old_be == addressed(
      past_size, past_offset
  ));
  a_out_old_value :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid |-> out_old_data == (past_old_data & out_bits));
  a_out_other_bytes_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid |-> ((out_new_data ^ past_old_data) & ~out_bits) == '0);
  a_out_match_compare_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && out_match |-> past_opcode == REQ_ATOMIC_COMPARE);
  a_out_compare_fail_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && !out_match && (past_opcode == REQ_ATOMIC_COMPARE) |-> out_new_data == past_old_data);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_compare_match :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && out_match && (past_size == 3'd4));
  c_compare_fail :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && !out_match && (past_opcode == REQ_ATOMIC_COMPARE));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid && $past(out_valid));

endmodule

bind mhn_amo mhn_amo_chk u_mhn_amo_chk (.*);
