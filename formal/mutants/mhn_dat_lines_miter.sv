// ============================================================================
// mhn_dat_lines_miter.sv : Buffer line state against a mutated copy
// ============================================================================

// The mutated copy is built by scripts/mutant_sby.py as mhn_gate_dat_lines.
// Every input is free and shared, and every register of the block is reset,
// so outputs and registers are compared in every cycle.

module mhn_dat_lines_miter
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                  trk_dat_alloc_valid,
    input agent_t                trk_dat_alloc_agent,
    input buf_kind_t             trk_dat_alloc_kind,
    input logic                  trk_dat_free_valid,
    input logic [  DATBUF_W-1:0] trk_dat_free_line,
    input logic                  send_push,
    input logic [  DATBUF_W-1:0] send_push_line,
    input logic                  send_push_free,
    input logic                  send_pop,
    input logic [  DATBUF_W-1:0] send_pop_line,
    input logic                  wq_push,
    input logic [  DATBUF_W-1:0] wq_push_line,
    input logic                  wq_pop,
    input logic [  DATBUF_W-1:0] wq_pop_line,
    input logic [NUM_DATBUF-1:0] event_pending_next
);

  localparam int SendCountWidth = 2;
  localparam int WriteCountWidth = $clog2(NUM_DATBUF + 1);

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

  `define MHN_MITER_LINES(MODULE, NAME)                                        \
  logic                         NAME``_alloc_ready;                           \
  logic [DATBUF_W-1:0]          NAME``_alloc_line;                            \
  logic                         NAME``_alloc_fire;                            \
  logic [NUM_DATBUF-1:0]        NAME``_owned;                                 \
  agent_t                       NAME``_owner [NUM_DATBUF];                    \
  buf_kind_t [NUM_DATBUF-1:0]   NAME``_kind;                                  \
  logic [SendCountWidth-1:0]    NAME``_sends [NUM_DATBUF];                    \
  logic [WriteCountWidth-1:0]   NAME``_writes [NUM_DATBUF];                   \
  logic [NUM_DATBUF-1:0]        NAME``_still;                                 \
  MODULE u_``NAME (                                                           \
      .clk                  (clk),                                            \
      .rst_n                (rst_n),                                          \
      .trk_dat_alloc_valid  (trk_dat_alloc_valid),                            \
      .trk_dat_alloc_agent  (trk_dat_alloc_agent),                            \
      .trk_dat_alloc_kind   (trk_dat_alloc_kind),                             \
      .dat_trk_alloc_ready  (NAME``_alloc_ready),                             \
      .dat_trk_alloc_line   (NAME``_alloc_line),                              \
      .trk_dat_free_valid   (trk_dat_free_valid),                             \
      .trk_dat_free_line    (trk_dat_free_line),                              \
      .send_push            (send_push),                                      \
      .send_push_line       (send_push_line),                                 \
      .send_push_free       (send_push_free),                                 \
      .send_pop             (send_pop),                                       \
      .send_pop_line        (send_pop_line),                                  \
      .wq_push              (wq_push),                                        \
      .wq_push_line         (wq_push_line),                                   \
      .wq_pop               (wq_pop),                                         \
      .wq_pop_line          (wq_pop_line),                                    \
      .event_pending_next   (event_pending_next),                             \
      .alloc_fire           (NAME``_alloc_fire),                              \
      .line_owned           (NAME``_owned),                                   \
      .line_owner           (NAME``_owner),                                   \
      .line_kind            (NAME``_kind),                                    \
      .line_sends           (NAME``_sends),                                   \
      .line_writes          (NAME``_writes),                                  \
      .line_still           (NAME``_still)                                    \
  );

  `MHN_MITER_LINES(mhn_dat_lines, gold)
  `MHN_MITER_LINES(mhn_gate_dat_lines, gate)

  // ==========================================================================
  // Outputs and registers
  // ==========================================================================

  always_comb begin
    if (rst_n) begin
      a_alloc_ready : assert (gold_alloc_ready == gate_alloc_ready);
      a_alloc_line : assert (gold_alloc_line == gate_alloc_line);
      a_alloc_fire : assert (gold_alloc_fire == gate_alloc_fire);
      a_owned : assert (gold_owned == gate_owned);
      a_kind : assert (gold_kind == gate_kind);
      a_still : assert (gold_still == gate_still);
      for (int line = 0; line < NUM_DATBUF; line++) begin
        assert (gold_owner[line] == gate_owner[line]);
        assert (gold_sends[line] == gate_sends[line]);
        assert (gold_writes[line] == gate_writes[line]);
      end
      a_write_pending : assert (u_gold.write_pending == u_gate.write_pending);
    end
  end

endmodule
