// ============================================================================
// mhn_amo.sv : Two-stage atomic ALU on a 16-byte window
// ============================================================================

module mhn_amo
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation, old window and operand beat
    input logic                         in_valid,
    input req_op_e                      in_opcode,
    input amo_size_t                    in_size,
    input amo_op_e                      in_amo_op,
    input beat_ofs_t                    in_offset,
    input logic      [AMO_WINDOW_W-1:0] in_old_data,
    input logic      [      DATA_W-1:0] in_operand_data,
    input logic      [        BE_W-1:0] in_operand_be,

    // Results
    output logic                        out_valid,
    output logic [    AMO_WINDOW_W-1:0] out_new_data,
    output logic [    AMO_WINDOW_W-1:0] out_old_data,
    output logic [AMO_WINDOW_BYTES-1:0] out_old_be,
    output logic                        out_match,

    // Partial results for a user that writes them in place
    output logic [    AMO_WINDOW_W-1:0] merge_data,
    output logic [AMO_WINDOW_BYTES-1:0] merge_be,
    output logic                        arith_valid,
    output logic [    AMO_WINDOW_W-1:0] arith_data,
    output logic [AMO_WINDOW_BYTES-1:0] arith_be
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int ByteW = 8;
  localparam int WindowBytes = AMO_WINDOW_BYTES;
  localparam int WindowOfsW = $clog2(WindowBytes);
  localparam int ArithW = 64;
  localparam int ValueW = 128;
  localparam int HighW = ValueW - ArithW;

  localparam amo_size_t Size1 = 3'd0;
  localparam amo_size_t Size2 = 3'd1;
  localparam amo_size_t Size4 = 3'd2;
  localparam amo_size_t Size8 = 3'd3;
  localparam amo_size_t Size16 = 3'd4;

  typedef logic [BE_W-1:0][ByteW-1:0] beat_t;
  typedef logic [WindowBytes-1:0][ByteW-1:0] window_t;
  typedef logic [WindowBytes-1:0] window_mask_t;
  typedef logic [WindowOfsW-1:0] window_ofs_t;
  typedef logic [ArithW-1:0] arith_t;
  typedef logic [ValueW-1:0] value_t;

  typedef enum logic [2:0] {
    BYTE_KEEP    = 3'h0,
    BYTE_CLR     = 3'h1,
    BYTE_SET     = 3'h2,
    BYTE_EOR     = 3'h3,
    BYTE_SWAP    = 3'h4,
    BYTE_COMPARE = 3'h5
  } byte_op_e;

  typedef enum logic [1:0] {
    ARITH_NONE = 2'h0,
    ARITH_ADD  = 2'h1,
    ARITH_MAX  = 2'h2,
    ARITH_MIN  = 2'h3
  } arith_op_e;

  // First stage: bytewise results placed, arithmetic operands at byte 0
  typedef struct packed {
    amo_size_t        size;
    arith_op_e        arith_op;
    logic             is_signed;
    logic             match;
    window_ofs_t      offset;
    window_t          merged;
    logic [HighW-1:0] old_high;
    arith_t           old_value;
    arith_t           operand_value;
  } align_stage_t;

  // Second stage: the output registers
  typedef struct packed {
    logic         match;
    window_mask_t old_be;
    window_t      new_data;
    window_t      old_data;
  } result_stage_t;

  // Sign or zero extension of a value of 2^size bytes held at byte 0
  function automatic arith_t extend(arith_t value, amo_size_t size, logic is_signed);
    arith_t extended;
    unique case (size)
      Size1: extended = {{(ArithW - ByteW) {is_signed & value[ByteW-1]}}, value[ByteW-1:0]};
      Size2: extended = {{(ArithW - 2 * ByteW) {is_signed & value[2*ByteW-1]}}, value[2*ByteW-1:0]};
      Size4: extended = {{(ArithW - 4 * ByteW) {is_signed & value[4*ByteW-1]}}, value[4*ByteW-1:0]};
      default: extended = value;
    endcase
    return extended;
  endfunction

  // Addressed bytes of the window
  function automatic window_mask_t addressed_bytes(amo_size_t size, window_ofs_t offset);
    window_mask_t size_mask;
    unique case (size)
      Size1:   size_mask = WindowBytes'(16'h0001);
      Size2:   size_mask = WindowBytes'(16'h0003);
      Size4:   size_mask = WindowBytes'(16'h000f);
      Size8:   size_mask = WindowBytes'(16'h00ff);
      Size16:  size_mask = WindowBytes'(16'hffff);
      default: size_mask = '0;
    endcase
    return size_mask << offset;
  endfunction

  // A naturally aligned value copied into every aligned slot of the window
  function automatic window_t replicate(value_t value, amo_size_t size);
    window_t beat;
    for (int b = 0; b < WindowBytes; b++) begin
      unique case (size)
        Size1:   beat[b] = value[0+:ByteW];
        Size2:   beat[b] = value[(b&1)*ByteW+:ByteW];
        Size4:   beat[b] = value[(b&3)*ByteW+:ByteW];
        Size8:   beat[b] = value[(b&7)*ByteW+:ByteW];
        default: beat[b] = value[(b&15)*ByteW+:ByteW];
      endcase
    end
    return beat;
  endfunction

  // ==========================================================================
  // Stage 1: decode, byte mask, bytewise operations, alignment
  // ==========================================================================

  byte_op_e     byte_op;
  arith_op_e    arith_op;
  logic         is_signed;
  logic         window_select;
  window_ofs_t  window_offset;
  window_mask_t addr_mask;
  window_t      old_bytes;
  beat_t        operand_beat;
  window_t      operand_bytes;
  window_t      swap_bytes;
  window_t      merged_bytes;
  logic         compare_equal;
  value_t       old_aligned;
  arith_t       operand_aligned;
  align_stage_t align_next;
  align_stage_t align_q;
  logic         align_valid_q;
  logic         align_enable;

  // Operation decode
  always_comb begin
    byte_op   = BYTE_KEEP;
    arith_op  = ARITH_NONE;
    is_signed = 1'b0;
    unique case (in_opcode)
      REQ_ATOMIC_SWAP:    byte_op = BYTE_SWAP;
      REQ_ATOMIC_COMPARE: byte_op = BYTE_COMPARE;
      default: begin
        unique case (in_amo_op)
          AMO_ADD:  arith_op = ARITH_ADD;
          AMO_CLR:  byte_op = BYTE_CLR;
          AMO_SET:  byte_op = BYTE_SET;
          AMO_EOR:  byte_op = BYTE_EOR;
          AMO_SMAX: begin
            arith_op  = ARITH_MAX;
            is_signed = 1'b1;
          end
          AMO_SMIN: begin
            arith_op  = ARITH_MIN;
            is_signed = 1'b1;
          end
          AMO_UMAX: arith_op = ARITH_MAX;
          default:  arith_op = ARITH_MIN;
        endcase
      end
    endcase
  end

  // Addressed bytes within the window
  assign window_select = in_offset[BEAT_OFS_W-1];
  assign window_offset = in_offset[WindowOfsW-1:0];

  assign addr_mask     = addressed_bytes(in_size, window_offset);

  // Operand bytes without their byte enable are read as zero, so a malformed
  // operand flit still gives a defined result.
  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      operand_beat[b] = in_operand_be[b] ? in_operand_data[b*ByteW+:ByteW] : '0;
    end
    for (int b = 0; b < WindowBytes; b++) begin
      old_bytes[b]     = in_old_data[b*ByteW+:ByteW];
      operand_bytes[b] = operand_beat[{window_select, window_ofs_t'(b)}];
    end
  end

  // Swap value moved onto the compare value. Only a 16-byte swap value lies in
  // the other window of the beat.
  always_comb begin
    for (int b = 0; b < WindowBytes; b++) begin
      unique case (in_size)
        Size2:   swap_bytes[b] = operand_bytes[b^2];
        Size4:   swap_bytes[b] = operand_bytes[b^4];
        Size8:   swap_bytes[b] = operand_bytes[b^8];
        default: swap_bytes[b] = operand_beat[{!window_select, window_ofs_t'(b)}];
      endcase
    end
  end

  // Compare over the addressed bytes
  always_comb begin
    compare_equal = 1'b1;
    for (int b = 0; b < WindowBytes; b++) begin
      if (addr_mask[b] && (old_bytes[b] != operand_bytes[b])) begin
        compare_equal = 1'b0;
      end
    end
  end

  // Bytewise operations in place
  always_comb begin
    for (int b = 0; b < WindowBytes; b++) begin
      merged_bytes[b] = old_bytes[b];
      if (addr_mask[b]) begin
        unique case (byte_op)
          BYTE_CLR:     merged_bytes[b] = old_bytes[b] & ~operand_bytes[b];
          BYTE_SET:     merged_bytes[b] = old_bytes[b] | operand_bytes[b];
          BYTE_EOR:     merged_bytes[b] = old_bytes[b] ^ operand_bytes[b];
          BYTE_SWAP:    merged_bytes[b] = operand_bytes[b];
          BYTE_COMPARE: merged_bytes[b] = compare_equal ? swap_bytes[b] : old_bytes[b];
          default:      merged_bytes[b] = old_bytes[b];
        endcase
      end
    end
  end

  // Addressed values moved to byte 0
  assign old_aligned     = value_t'(in_old_data >> {window_offset, 3'b000});
  assign operand_aligned = arith_t'(AMO_WINDOW_W'(operand_bytes) >> {window_offset, 3'b000});

  always_comb begin
    align_next.size          = in_size;
    align_next.arith_op      = arith_op;
    align_next.is_signed     = is_signed;
    align_next.match         = (byte_op == BYTE_COMPARE) && compare_equal;
    align_next.offset        = window_offset;
    align_next.merged        = merged_bytes;
    align_next.old_high      = old_aligned[ValueW-1:ArithW];
    align_next.old_value     = extend(old_aligned[ArithW-1:0], in_size, is_signed);
    align_next.operand_value = extend(operand_aligned, in_size, is_signed);
  end

  // Early bytewise result, the old window for arithmetic operations
  assign merge_data   = merged_bytes;
  assign merge_be     = addr_mask;

  assign align_enable = in_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (align_enable) begin
      align_q <= align_next;
    end
  end

  // ==========================================================================
  // Stage 2: add or compare, placement, merge
  // ==========================================================================

  window_mask_t  align_mask;
  arith_t        sum;
  logic          old_less;
  arith_t        arith_result;
  window_t       arith_placed;
  window_t       old_placed;
  result_stage_t result_next;
  result_stage_t result_q;
  logic          result_valid_q;
  logic          result_enable;

  // Byte mask decoded again rather than carried in flip-flops
  assign align_mask = addressed_bytes(align_q.size, align_q.offset);

  // One 65-bit signed compare serves both signednesses, because the values
  // arrive zero-extended for UMAX and UMIN.
  assign sum = align_q.old_value + align_q.operand_value;
  assign old_less = $signed(
      {align_q.is_signed & align_q.old_value[ArithW-1], align_q.old_value}
  ) < $signed(
      {align_q.is_signed & align_q.operand_value[ArithW-1], align_q.operand_value}
  );

  always_comb begin
    unique case (align_q.arith_op)
      ARITH_ADD: arith_result = sum;
      ARITH_MAX: arith_result = old_less ? align_q.operand_value : align_q.old_value;
      ARITH_MIN: arith_result = old_less ? align_q.old_value : align_q.operand_value;
      default:   arith_result = align_q.old_value;
    endcase
  end

  // Results back into the addressed bytes
  assign arith_placed = replicate(value_t'(arith_result), align_q.size);
  assign old_placed   = replicate({align_q.old_high, align_q.old_value}, align_q.size);

  always_comb begin
    result_next.match  = align_q.match;
    result_next.old_be = align_mask;
    for (int b = 0; b < WindowBytes; b++) begin
      result_next.new_data[b] = align_q.merged[b];
      result_next.old_data[b] = '0;
      if (align_mask[b]) begin
        result_next.old_data[b] = old_placed[b];
        if (align_q.arith_op != ARITH_NONE) begin
          result_next.new_data[b] = arith_placed[b];
        end
      end
    end
  end

  // Early arithmetic result
  assign arith_valid   = align_valid_q && (align_q.arith_op != ARITH_NONE);
  assign arith_data    = arith_placed;
  assign arith_be      = align_mask;

  assign result_enable = align_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (result_enable) begin
      result_q <= result_next;
    end
  end

  assign out_valid    = result_valid_q;
  assign out_new_data = result_q.new_data;
  assign out_old_data = result_q.old_data;
  assign out_old_be   = result_q.old_be;
  assign out_match    = result_q.match;

endmodule
