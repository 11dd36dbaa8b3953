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
    output logic         dat_trk_amo_ready,
    output logic         dat_trk_amo_done_valid,
    output trk_idx_t     dat_trk_amo_done_trk,

    // Line store reads
    output logic              amo_read_valid,
    output logic [SLOT_W-1:0] amo_read_slot,
    input  logic              amo_read_grant,
    input  logic [DATA_W-1:0] read_data,
    output logic [SLOT_W-1:0] amo_operand_slot,
    input  logic [  BE_W-1:0] amo_operand_be,

    // Line store writes
    output logic              amo_write_valid,
    input  logic              amo_write_ready,
    output logic [SLOT_W-1:0] amo_write_slot,
    output logic              amo_write_operand,
    output logic [  BE_W-1:0] amo_write_be,
    output logic [DATA_W-1:0] amo_write_data,

    // Run state for the bound checker
    output logic amo_take
);

  localparam int Windows = BE_W / AMO_WINDOW_BYTES;
  localparam int WindowOfsW = $clog2(AMO_WINDOW_BYTES);

  localparam amo_size_t Size1 = 3'd0;
  localparam amo_size_t Size2 = 3'd1;
  localparam amo_size_t Size4 = 3'd2;
  localparam amo_size_t Size8 = 3'd3;
  localparam amo_size_t Size16 = 3'd4;

  // Two reads, the ALU cycle, then the operand line and the old line writes
  typedef enum logic [2:0] {
    AMO_IDLE          = 3'h0,
    AMO_READ_OLD      = 3'h1,
    AMO_READ_OPERAND  = 3'h2,
    AMO_RUN           = 3'h3,
    AMO_WRITE_OPERAND = 3'h4,
    AMO_WRITE_NEW     = 3'h5
  } amo_state_e;

  amo_state_e                          state_q;
  amo_state_e                          state_next;
  logic                                ready_q;
  trk_dat_amo_t                        run_q;
  logic                                old_arrive_q;
  logic         [    AMO_WINDOW_W-1:0] old_window_q;
  logic         [    AMO_WINDOW_W-1:0] new_window_q;
  logic         [    AMO_WINDOW_W-1:0] new_window;
  logic                                window;
  logic         [AMO_WINDOW_BYTES-1:0] window_be;
  logic         [AMO_WINDOW_BYTES-1:0] size_be;
  logic                                new_write_fire;
  logic                                alu_valid;
  logic         [    AMO_WINDOW_W-1:0] alu_merge_data;
  logic                                alu_arith_valid;
  logic         [    AMO_WINDOW_W-1:0] alu_arith_data;

  // The windowed results are not used, because the buffer lines hold both
  // values, and the byte mask is decoded here from the held run. Synthesis
  // removes the registers behind them.
  // verilator lint_off UNUSEDSIGNAL
  logic                                alu_out_valid;
  logic         [    AMO_WINDOW_W-1:0] alu_new_data;
  logic         [    AMO_WINDOW_W-1:0] alu_old_data;
  logic         [AMO_WINDOW_BYTES-1:0] alu_old_be;
  logic                                alu_match;
  logic         [AMO_WINDOW_BYTES-1:0] alu_merge_be;
  logic         [AMO_WINDOW_BYTES-1:0] alu_arith_be;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Run handshake
  // ==========================================================================

  // One run at a time. Ready drops after the take and rises with done, once
  // the last write is in the store.
  assign dat_trk_amo_ready = ready_q;
  assign amo_take          = trk_dat_amo_valid && ready_q;
  assign new_write_fire    = state_q == AMO_WRITE_NEW && amo_write_ready;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      AMO_IDLE: begin
        if (amo_take) begin
          state_next = amo_read_grant ? AMO_READ_OPERAND : AMO_READ_OLD;
        end
      end
      AMO_READ_OLD: begin
        if (amo_read_grant) begin
          state_next = AMO_READ_OPERAND;
        end
      end
      AMO_READ_OPERAND: begin
        if (amo_read_grant) begin
          state_next = AMO_RUN;
        end
      end
      AMO_RUN, AMO_WRITE_OPERAND: begin
        state_next = amo_write_ready ? AMO_WRITE_NEW : AMO_WRITE_OPERAND;
      end
      AMO_WRITE_NEW: begin
        if (amo_write_ready) begin
          state_next = AMO_IDLE;
        end
      end
      default: state_next = AMO_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= AMO_IDLE;
      ready_q                <= 1'b0;
      old_arrive_q           <= 1'b0;
      dat_trk_amo_done_valid <= 1'b0;
      dat_trk_amo_done_trk   <= '0;
    end else begin
      state_q                <= state_next;
      ready_q                <= state_next == AMO_IDLE;
      old_arrive_q           <= amo_read_grant && (state_q == AMO_IDLE || state_q == AMO_READ_OLD);
      dat_trk_amo_done_valid <= new_write_fire;
      if (new_write_fire) begin
        dat_trk_amo_done_trk <= run_q.trk;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (amo_take) begin
      run_q <= trk_dat_amo;
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  // The old beat is read in the cycle of the take when the port is free, from
  // the request itself, and from the held run after that
  always_comb begin
    amo_read_valid = 1'b0;
    amo_read_slot  = {run_q.operand_line, run_q.data_id};
    unique case (state_q)
      AMO_IDLE: begin
        amo_read_valid = amo_take;
        amo_read_slot  = {trk_dat_amo.old_line, trk_dat_amo.data_id};
      end
      AMO_READ_OLD: begin
        amo_read_valid = 1'b1;
        amo_read_slot  = {run_q.old_line, run_q.data_id};
      end
      AMO_READ_OPERAND: amo_read_valid = 1'b1;
      default: amo_read_valid = 1'b0;
    endcase
  end

  assign amo_operand_slot = {run_q.operand_line, run_q.data_id};

  // Only the window of the old beat that holds the addressed bytes is kept.
  // The operand beat goes from the store output straight into the ALU.
  assign window = run_q.offset[BEAT_OFS_W-1];

  always_ff @(posedge clk) begin
    if (old_arrive_q) begin
      old_window_q <= read_data[window*AMO_WINDOW_W+:AMO_WINDOW_W];
    end
  end

  // ==========================================================================
  // ALU
  // ==========================================================================

  assign alu_valid = state_q == AMO_RUN;

  mhn_amo u_amo (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (alu_valid),
      .in_opcode      (run_q.opcode),
      .in_size        (run_q.size),
      .in_amo_op      (run_q.amo_op),
      .in_offset      (run_q.offset),
      .in_old_data    (old_window_q),
      .in_operand_data(read_data),
      .in_operand_be  (amo_operand_be),
      .out_valid      (alu_out_valid),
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

  // The bytewise result is held from the ALU cycle, and an arithmetic result
  // replaces it one cycle later. A write in that cycle takes the arithmetic
  // result straight from the ALU.
  always_ff @(posedge clk) begin
    if (alu_valid) begin
      new_window_q <= alu_merge_data;
    end else if (alu_arith_valid) begin
      new_window_q <= alu_arith_data;
    end
  end

  assign new_window = alu_arith_valid ? alu_arith_data : new_window_q;

  // ==========================================================================
  // Writes
  // ==========================================================================

  // Addressed bytes of the beat
  always_comb begin
    unique case (run_q.size)
      Size1:   size_be = AMO_WINDOW_BYTES'(16'h0001);
      Size2:   size_be = AMO_WINDOW_BYTES'(16'h0003);
      Size4:   size_be = AMO_WINDOW_BYTES'(16'h000f);
      Size8:   size_be = AMO_WINDOW_BYTES'(16'h00ff);
      Size16:  size_be = AMO_WINDOW_BYTES'(16'hffff);
      default: size_be = '0;
    endcase
  end

  assign window_be = size_be << run_q.offset[WindowOfsW-1:0];

  // The old bytes go into the operand line first, then the new value into
  // the old line. An arithmetic operation skips the bytewise write, which
  // would only rewrite the old bytes.
  assign amo_write_valid = state_q == AMO_RUN || state_q == AMO_WRITE_OPERAND ||
      state_q == AMO_WRITE_NEW;
  assign amo_write_operand = state_q != AMO_WRITE_NEW;
  assign amo_write_slot = amo_write_operand ? {run_q.operand_line, run_q.data_id} :
      {run_q.old_line, run_q.data_id};
  assign amo_write_be = BE_W'(window_be) << (window * AMO_WINDOW_BYTES);
  assign amo_write_data = amo_write_operand ? {Windows{old_window_q}} : {Windows{new_window}};

endmodule
