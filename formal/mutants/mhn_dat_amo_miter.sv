// ============================================================================
// mhn_dat_amo_miter.sv : Buffer atomic unit against a mutated copy
// ============================================================================

// The mutated copy is built by scripts/mutant_sby.py as mhn_gate_dat_amo.
// Both copies instantiate the same mhn_amo.

module mhn_dat_amo_miter
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                      trk_dat_amo_valid,
    input trk_dat_amo_t              trk_dat_amo,
    input logic                      amo_read_grant,
    input logic         [DATA_W-1:0] read_data,
    input logic         [  BE_W-1:0] amo_operand_be,
    input logic                      amo_write_ready
);

  localparam int SlotW = DATBUF_W + 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ==========================================================================
  // The two copies
  // ==========================================================================

  `define MHN_MITER_DAT_AMO(MODULE, NAME)                                      \
  logic                NAME``_ready;                                          \
  logic                NAME``_done_valid;                                     \
  trk_idx_t            NAME``_done_trk;                                       \
  logic                NAME``_read_valid;                                     \
  logic [SlotW-1:0]    NAME``_read_slot;                                      \
  logic [SlotW-1:0]    NAME``_operand_slot;                                   \
  logic                NAME``_write_valid;                                    \
  logic [SlotW-1:0]    NAME``_write_slot;                                     \
  logic                NAME``_write_operand;                                  \
  logic [BE_W-1:0]     NAME``_write_be;                                       \
  logic [DATA_W-1:0]   NAME``_write_data;                                     \
  logic                NAME``_take;                                           \
  MODULE #(                                                                   \
      .SLOT_W(SlotW)                                                          \
  ) u_``NAME (                                                                \
      .clk                   (clk),                                           \
      .rst_n                 (rst_n),                                         \
      .trk_dat_amo_valid     (trk_dat_amo_valid),                             \
      .trk_dat_amo           (trk_dat_amo),                                   \
      .dat_trk_amo_ready     (NAME``_ready),                                  \
      .dat_trk_amo_done_valid(NAME``_done_valid),                             \
      .dat_trk_amo_done_trk  (NAME``_done_trk),                               \
      .amo_read_valid        (NAME``_read_valid),                             \
      .amo_read_slot         (NAME``_read_slot),                              \
      .amo_read_grant        (amo_read_grant),                                \
      .read_data             (read_data),                                     \
      .amo_operand_slot      (NAME``_operand_slot),                           \
      .amo_operand_be        (amo_operand_be),                                \
      .amo_write_valid       (NAME``_write_valid),                            \
      .amo_write_ready       (amo_write_ready),                               \
      .amo_write_slot        (NAME``_write_slot),                             \
      .amo_write_operand     (NAME``_write_operand),                          \
      .amo_write_be          (NAME``_write_be),                               \
      .amo_write_data        (NAME``_write_data),                             \
      .amo_take              (NAME``_take)                                    \
  );

  `MHN_MITER_DAT_AMO(mhn_dat_amo, gold)
  `MHN_MITER_DAT_AMO(mhn_gate_dat_amo, gate)

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // States of mhn_dat_amo, repeated here because read_slang takes no
  // hierarchical reference to an enum member. The encodings must match.
  typedef enum logic [2:0] {
    AMO_IDLE          = 3'h0,
    AMO_READ_OLD      = 3'h1,
    AMO_READ_OPERAND  = 3'h2,
    AMO_RUN           = 3'h3,
    AMO_WRITE_OPERAND = 3'h4,
    AMO_WRITE_NEW     = 3'h5
  } amo_state_e;

  amo_state_e state;
  logic       in_flight;

  assign state     = amo_state_e'(u_gold.state_q);
  assign in_flight = state != AMO_IDLE;

  always_comb begin
    if (rst_n) begin
      a_ready : assert (gold_ready == gate_ready);
      a_take : assert (gold_take == gate_take);
      a_done_valid : assert (gold_done_valid == gate_done_valid);
      a_read_valid : assert (gold_read_valid == gate_read_valid);
      a_write_valid : assert (gold_write_valid == gate_write_valid);
      if (gold_done_valid) begin
        a_done_trk : assert (gold_done_trk == gate_done_trk);
      end
      if (gold_read_valid) begin
        a_read_slot : assert (gold_read_slot == gate_read_slot);
      end
      if (in_flight) begin
        a_operand_slot : assert (gold_operand_slot == gate_operand_slot);
      end
      if (gold_write_valid) begin
        a_write_slot : assert (gold_write_slot == gate_write_slot);
        a_write_operand : assert (gold_write_operand == gate_write_operand);
        a_write_be : assert (gold_write_be == gate_write_be);
        a_write_data : assert (gold_write_data == gate_write_data);
      end
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  // The run, the windows and the ALU stage have no reset and are compared in
  // the states that read them. The old window is loaded in the first
  // READ_OPERAND cycle, while old_arrive_q is high, and read from RUN on.
  always_comb begin
    if (rst_n) begin
      a_state : assert (u_gold.state_q == u_gate.state_q);
      a_ready_q : assert (u_gold.ready_q == u_gate.ready_q);
      a_ready_idle : assert (!u_gold.ready_q || !in_flight);
      a_done_trk_q : assert (u_gold.dat_trk_amo_done_trk == u_gate.dat_trk_amo_done_trk);
      a_align_valid : assert (u_gold.u_amo.align_valid_q == u_gate.u_amo.align_valid_q);
      a_result_valid : assert (u_gold.u_amo.result_valid_q == u_gate.u_amo.result_valid_q);
      if (in_flight) begin
        a_old_arrive : assert (u_gold.old_arrive_q == u_gate.old_arrive_q);
        a_run : assert (u_gold.run_q == u_gate.run_q);
      end
      if (((state == AMO_READ_OPERAND) && !u_gold.old_arrive_q) ||
          (state == AMO_RUN) ||
          (state == AMO_WRITE_OPERAND)) begin
        a_old_window : assert (u_gold.old_window_q == u_gate.old_window_q);
      end
      if ((state == AMO_WRITE_OPERAND) || (state == AMO_WRITE_NEW)) begin
        a_new_window : assert (u_gold.new_window_q == u_gate.new_window_q);
      end
      if (u_gold.u_amo.align_valid_q) begin
        a_align : assert (u_gold.u_amo.align_q == u_gate.u_amo.align_q);
      end
    end
  end

endmodule
