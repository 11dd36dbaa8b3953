// ============================================================================
// mhn_dat_amo.sv : Atomic ALU between two buffer lines
// ============================================================================

module mhn_dat_amo
  import mhn_pkg::*;
#(
    parameter int SLOT_W = DATBUF_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic         trk_dat_amo_valid,
    input  trk_dat_amo_t trk_dat_amo,
    output logic         dat_trk_amo_done_valid,
    output trk_idx_t     dat_trk_amo_done_trk,

    // Line store reads
    output logic [SLOT_W-1:0] amo_old_slot,
    input  logic [DATA_W-1:0] amo_old_data,
    output logic [SLOT_W-1:0] amo_operand_slot,
    input  logic [DATA_W-1:0] amo_operand_data,
    input  logic [  BE_W-1:0] amo_operand_be,

    // Line store writes
    output logic              amo_write_valid,
    output logic [SLOT_W-1:0] amo_write_old_slot,
    output logic [SLOT_W-1:0] amo_write_operand_slot,
    output logic [DATA_W-1:0] amo_write_new_data,
    output logic [DATA_W-1:0] amo_write_old_data,
    output logic [  BE_W-1:0] amo_write_be
);

  localparam int Stages = 2;
  localparam int Windows = BE_W / AMO_WINDOW_BYTES;

  typedef struct packed {
    trk_idx_t          trk;
    logic [SLOT_W-1:0] old_slot;
    logic [SLOT_W-1:0] operand_slot;
    logic              window;
  } tag_t;

  tag_t                        tag_q        [Stages];
  logic                        window;
  logic [    AMO_WINDOW_W-1:0] old_window;
  logic                        alu_valid;
  logic [    AMO_WINDOW_W-1:0] alu_new_data;
  logic [    AMO_WINDOW_W-1:0] alu_old_data;
  logic [AMO_WINDOW_BYTES-1:0] alu_old_be;

  // Only the beat results are written back; the compare result needs no action
  // verilator lint_off UNUSEDSIGNAL
  logic                        alu_match;
  // verilator lint_on UNUSEDSIGNAL

  // Beats of the addressed half
  assign amo_old_slot     = {trk_dat_amo.old_line, trk_dat_amo.data_id};
  assign amo_operand_slot = {trk_dat_amo.operand_line, trk_dat_amo.data_id};

  // Window of the old beat that holds the addressed bytes
  assign window           = trk_dat_amo.offset[BEAT_OFS_W-1];
  assign old_window       = amo_old_data[window*AMO_WINDOW_W+:AMO_WINDOW_W];

  mhn_amo u_amo (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (trk_dat_amo_valid),
      .in_opcode      (trk_dat_amo.opcode),
      .in_size        (trk_dat_amo.size),
      .in_amo_op      (trk_dat_amo.amo_op),
      .in_offset      (trk_dat_amo.offset),
      .in_old_data    (old_window),
      .in_operand_data(amo_operand_data),
      .in_operand_be  (amo_operand_be),
      .out_valid      (alu_valid),
      .out_new_data   (alu_new_data),
      .out_old_data   (alu_old_data),
      .out_old_be     (alu_old_be),
      .out_match      (alu_match)
  );

  // Slots and tracker follow the ALU stages
  always_ff @(posedge clk) begin
    if (trk_dat_amo_valid) begin
      tag_q[0].trk          <= trk_dat_amo.trk;
      tag_q[0].old_slot     <= amo_old_slot;
      tag_q[0].operand_slot <= amo_operand_slot;
      tag_q[0].window       <= window;
    end
    tag_q[1] <= tag_q[0];
  end

  // Results written back into their window
  assign amo_write_valid        = alu_valid;
  assign amo_write_old_slot     = tag_q[1].old_slot;
  assign amo_write_operand_slot = tag_q[1].operand_slot;
  assign amo_write_new_data     = {Windows{alu_new_data}};
  assign amo_write_old_data     = {Windows{alu_old_data}};
  assign amo_write_be           = BE_W'(alu_old_be) << (tag_q[1].window * AMO_WINDOW_BYTES);

  // Done follows the write, so a send or memory write started on it reads the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_trk_amo_done_valid <= 1'b0;
      dat_trk_amo_done_trk   <= '0;
    end else begin
      dat_trk_amo_done_valid <= alu_valid;
      if (alu_valid) begin
        dat_trk_amo_done_trk <= tag_q[1].trk;
      end
    end
  end

endmodule
