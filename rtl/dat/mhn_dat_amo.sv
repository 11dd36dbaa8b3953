// ============================================================================
// mhn_dat_amo.sv : Atomic ALU between two buffer lines
// ============================================================================

module mhn_dat_amo
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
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

    // Line store writes in the cycle of the run
    output logic              amo_run_valid,
    output logic [SLOT_W-1:0] amo_run_old_slot,
    output logic [SLOT_W-1:0] amo_run_operand_slot,
    output logic [DATA_W-1:0] amo_run_new_data,
    output logic [DATA_W-1:0] amo_run_old_data,
    output logic [  BE_W-1:0] amo_run_be,

    // Line store write of the arithmetic result, one cycle later
    output logic              amo_arith_valid,
    output logic [SLOT_W-1:0] amo_arith_slot,
    output logic [DATA_W-1:0] amo_arith_data,
    output logic [  BE_W-1:0] amo_arith_be
);

  localparam int Windows = BE_W / AMO_WINDOW_BYTES;

  typedef struct packed {
    trk_idx_t          trk;
    logic [SLOT_W-1:0] old_slot;
    logic              window;
  } tag_t;

  tag_t                            tag_q;
  trk_idx_t                        done_trk_q;
  logic                            window;
  logic     [    AMO_WINDOW_W-1:0] old_window;
  logic                            alu_valid;
  logic     [    AMO_WINDOW_W-1:0] alu_merge_data;
  logic     [AMO_WINDOW_BYTES-1:0] alu_merge_be;
  logic                            alu_arith_valid;
  logic     [    AMO_WINDOW_W-1:0] alu_arith_data;
  logic     [AMO_WINDOW_BYTES-1:0] alu_arith_be;

  // The windowed results are not used, because the buffer lines hold both values.
  // Synthesis removes the registers behind them.
  // verilator lint_off UNUSEDSIGNAL
  logic     [    AMO_WINDOW_W-1:0] alu_new_data;
  logic     [    AMO_WINDOW_W-1:0] alu_old_data;
  logic     [AMO_WINDOW_BYTES-1:0] alu_old_be;
  logic                            alu_match;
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
      .out_match      (alu_match),
      .merge_data     (alu_merge_data),
      .merge_be       (alu_merge_be),
      .arith_valid    (alu_arith_valid),
      .arith_data     (alu_arith_data),
      .arith_be       (alu_arith_be)
  );

  // ==========================================================================
  // Run cycle
  // ==========================================================================

  // The bytewise result goes into the old line, and the old bytes, still at
  // the read port, into the same bytes of the operand line. An arithmetic
  // operation only rewrites the old bytes here.
  assign amo_run_valid        = trk_dat_amo_valid;
  assign amo_run_old_slot     = amo_old_slot;
  assign amo_run_operand_slot = amo_operand_slot;
  assign amo_run_new_data     = {Windows{alu_merge_data}};
  assign amo_run_old_data     = amo_old_data;
  assign amo_run_be           = BE_W'(alu_merge_be) << (window * AMO_WINDOW_BYTES);

  // ==========================================================================
  // Arithmetic cycle
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (trk_dat_amo_valid) begin
      tag_q.trk      <= trk_dat_amo.trk;
      tag_q.old_slot <= amo_old_slot;
      tag_q.window   <= window;
    end
    done_trk_q <= tag_q.trk;
  end

  assign amo_arith_valid = alu_arith_valid;
  assign amo_arith_slot  = tag_q.old_slot;
  assign amo_arith_data  = {Windows{alu_arith_data}};
  assign amo_arith_be    = BE_W'(alu_arith_be) << (tag_q.window * AMO_WINDOW_BYTES);

  // Done keeps the latency of the windowed results, so a send or memory write
  // started on it finds both lines written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_trk_amo_done_valid <= 1'b0;
      dat_trk_amo_done_trk   <= '0;
    end else begin
      dat_trk_amo_done_valid <= alu_valid;
      if (alu_valid) begin
        dat_trk_amo_done_trk <= done_trk_q;
      end
    end
  end

endmodule
