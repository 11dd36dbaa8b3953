// ============================================================================
// mhn_dat_store.sv : Buffer line storage with byte merge
// ============================================================================

module mhn_dat_store
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SLOT_W = DATBUF_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Reservation empties the line
    input logic                alloc_fire,
    input logic [DATBUF_W-1:0] alloc_line,

    // DAT in beat
    input logic                in_accept,
    input logic [DATBUF_W-1:0] in_line,
    input logic                in_data_id,
    input logic                in_write,
    input logic [    BE_W-1:0] in_be,
    input logic [  DATA_W-1:0] in_data,

    // Memory beat
    input logic                  r_to_buffer,
    input logic [  DATBUF_W-1:0] r_line,
    input logic                  r_data_id,
    input logic [AXI_DATA_W-1:0] r_data,

    // Atomic results
    input logic              amo_run_valid,
    input logic [SLOT_W-1:0] amo_run_old_slot,
    input logic [SLOT_W-1:0] amo_run_operand_slot,
    input logic [DATA_W-1:0] amo_run_new_data,
    input logic [DATA_W-1:0] amo_run_old_data,
    input logic [  BE_W-1:0] amo_run_be,
    input logic              amo_arith_valid,
    input logic [SLOT_W-1:0] amo_arith_slot,
    input logic [DATA_W-1:0] amo_arith_data,
    input logic [  BE_W-1:0] amo_arith_be,

    // Read ports, a beat each
    input  logic [SLOT_W-1:0] send_slot,
    output logic [DATA_W-1:0] send_data,
    output logic [  BE_W-1:0] send_be,
    input  logic [SLOT_W-1:0] amo_old_slot,
    output logic [DATA_W-1:0] amo_old_data,
    input  logic [SLOT_W-1:0] amo_operand_slot,
    output logic [DATA_W-1:0] amo_operand_data,
    output logic [  BE_W-1:0] amo_operand_be,
    input  logic [SLOT_W-1:0] w_slot,
    output logic [DATA_W-1:0] w_data,
    output logic [  BE_W-1:0] w_strb
);

  localparam int NumBeats = 2;
  localparam int NumSlots = NUM_DATBUF * NumBeats;

  typedef logic [DATBUF_W-1:0] line_idx_t;

  // Per beat slot: full line data present, and bytes written by write data
  logic [NumSlots-1:0]             slot_full;
  logic [NumSlots-1:0][  BE_W-1:0] slot_written;
  logic [NumSlots-1:0][DATA_W-1:0] slot_data;

  // Write data lands on its byte enables. Snoop and memory data fill only the
  // bytes that write data has not written, so either may arrive first.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    localparam line_idx_t SlotLine = line_idx_t'(slot / NumBeats);
    localparam logic SlotBeat = 1'(slot % NumBeats);

    logic            in_hit;
    logic            r_hit;
    logic            arith_hit;
    logic            new_hit;
    logic            old_hit;
    logic            operand_hit;
    logic [BE_W-1:0] in_bytes;
    logic [BE_W-1:0] r_bytes;

    assign in_hit      = in_accept && in_line == SlotLine && in_data_id == SlotBeat;
    assign r_hit       = r_to_buffer && r_line == SlotLine && r_data_id == SlotBeat;
    assign arith_hit   = amo_arith_valid && amo_arith_slot == SLOT_W'(slot);
    assign new_hit     = amo_run_valid && amo_run_old_slot == SLOT_W'(slot);
    assign old_hit     = amo_run_valid && amo_run_operand_slot == SLOT_W'(slot);
    assign operand_hit = amo_run_valid && amo_run_operand_slot[SLOT_W-1:1] == SlotLine;

    always_comb begin
      if (in_write) begin
        in_bytes = {BE_W{in_hit}} & in_be;
      end else begin
        in_bytes = {BE_W{in_hit}} & ~slot_written[slot];
      end
      r_bytes = {BE_W{r_hit}} & ~slot_written[slot] & ~in_bytes;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else if (alloc_fire && alloc_line == SlotLine) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else if (operand_hit) begin
        // The operand line now holds the old value for CompData, marked by its
        // byte valids alone, so its other beat is sent with be all zero.
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= old_hit ? amo_run_be : '0;
      end else begin
        if ((in_hit && !in_write) || r_hit) begin
          slot_full[slot] <= 1'b1;
        end
        if (in_hit && in_write) begin
          slot_written[slot] <= slot_written[slot] | in_be;
        end
      end
    end

    // Line data is not reset, because the full bits and byte valids say what it holds
    for (genvar byte_index = 0; byte_index < BE_W; byte_index++) begin : gen_byte
      always_ff @(posedge clk) begin
        if (arith_hit && amo_arith_be[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= amo_arith_data[byte_index*8+:8];
        end else if (new_hit && amo_run_be[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= amo_run_new_data[byte_index*8+:8];
        end else if (old_hit && amo_run_be[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= amo_run_old_data[byte_index*8+:8];
        end else if (in_bytes[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= in_data[byte_index*8+:8];
        end else if (r_bytes[byte_index]) begin
          slot_data[slot][byte_index*8+:8] <= r_data[byte_index*8+:8];
        end
      end
    end
  end

  // A sent line is full, except the operand line of an atomic after its run
  assign send_data        = slot_data[send_slot];
  assign send_be          = slot_full[send_slot] ? '1 : slot_written[send_slot];
  assign amo_old_data     = slot_data[amo_old_slot];
  assign amo_operand_data = slot_data[amo_operand_slot];
  assign amo_operand_be   = slot_written[amo_operand_slot];
  assign w_data           = slot_data[w_slot];
  assign w_strb           = slot_full[w_slot] ? '1 : slot_written[w_slot];

endmodule
