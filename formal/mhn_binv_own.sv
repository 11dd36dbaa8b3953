// ============================================================================
// mhn_binv_own.sv : Proof harness of back-invalidation slot ownership
// ============================================================================

module mhn_binv_own
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                           start_offer,
    input dir_binv_start_t                start,
    input logic                           cleared_offer,
    input binv_idx_t                      cleared_pick,
    input logic                           clear_ready,
    input line_t                          slot_line   [NUM_BINV],
    input logic                           job_ready,
    input logic                           snp_done_valid,
    input binv_idx_t                      snp_done_slot,
    input logic                           buf_ready,
    input logic            [DATBUF_W-1:0] buf_line,
    input logic                           dat_evt_valid,
    input binv_idx_t                      dat_evt_slot,
    input dat_evt_e                       dat_evt_kind,
    input logic                           dat_evt_pass_dirty,
    input logic                           free_ready,
    input logic                           aw_ready
);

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
  // Unit under proof
  // ==========================================================================

  logic                           start_valid;
  logic            [NUM_BINV-1:0] busy;
  binv_pin_t                      pin         [NUM_BINV];
  logic                           cleared_valid;
  logic                           clear_valid;
  trk_dir_req_t                   clear_req;
  logic                           job_valid;
  trk_snp_job_t                   job;
  logic            [  BINV_W:0]   jobs_held;
  logic                           buf_valid;
  agent_t                         buf_agent;
  logic                           free_valid;
  logic            [DATBUF_W-1:0] free_line;
  logic                           aw_valid;
  trk_axi_aw_t                    aw;

  mhn_binv u_binv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_binv_start_valid(start_valid),
      .dir_binv_start      (start),
      .binv_dir_busy       (busy),
      .binv_dir_pin        (pin),
      .cleared_valid       (cleared_valid),
      .cleared_slot        (cleared_pick),
      .clear_valid         (clear_valid),
      .clear_req           (clear_req),
      .clear_ready         (clear_ready),
      .haz_binv_line       (slot_line),
      .job_valid           (job_valid),
      .job                 (job),
      .job_ready           (job_ready),
      .jobs_held           (jobs_held),
      .snp_done_valid      (snp_done_valid),
      .snp_done_slot       (snp_done_slot),
      .buf_valid           (buf_valid),
      .buf_agent           (buf_agent),
      .buf_ready           (buf_ready),
      .buf_line            (buf_line),
      .dat_evt_valid       (dat_evt_valid),
      .dat_evt_slot        (dat_evt_slot),
      .dat_evt_kind        (dat_evt_kind),
      .dat_evt_pass_dirty  (dat_evt_pass_dirty),
      .free_valid          (free_valid),
      .free_line           (free_line),
      .free_ready          (free_ready),
      .aw_valid            (aw_valid),
      .aw                  (aw),
      .aw_ready            (aw_ready)
  );

  // ==========================================================================
  // Directory side
  // ==========================================================================

  // The directory starts only a slot that shows free, which the directory
  // proof shows, and answers CLEARED once for each clear that it accepted
  logic [NUM_BINV-1:0] owned_q;
  logic [NUM_BINV-1:0] clear_out_q;
  logic                clear_fire;

  assign start_valid   = rst_n && start_offer && !busy[start.slot];
  assign cleared_valid = rst_n && cleared_offer && clear_out_q[cleared_pick];
  assign clear_fire    = clear_valid && clear_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q     <= '0;
      clear_out_q <= '0;
    end else begin
      if (cleared_valid) begin
        owned_q[cleared_pick]     <= 1'b0;
        clear_out_q[cleared_pick] <= 1'b0;
      end
      if (clear_fire) begin
        clear_out_q[clear_req.slot] <= 1'b1;
      end
      if (start_valid) begin
        owned_q[start.slot] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A slot is busy exactly from its start to its CLEARED, so it is neither
  // lost nor given to a second start, and it sends one clear per start
  // Strengthening: the busy bit is the registered phase, and the clear is out
  // exactly in the clearing phase
  logic [NUM_BINV-1:0] phase_busy;
  logic [NUM_BINV-1:0] phase_clearing;

  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_phase
    assign phase_busy[slot]     = (u_binv.slot_phase[slot] != 3'h0);
    assign phase_clearing[slot] = (u_binv.slot_phase[slot] == 3'h7);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_phase_busy : assert (phase_busy == busy);
      a_phase_clearing : assert (phase_clearing == clear_out_q);
      a_busy_owned : assert (busy == owned_q);
      a_clear_owned : assert (!clear_valid || (owned_q[clear_req.slot] && !clear_out_q[clear_req.slot]));
      a_clear_op : assert (!clear_valid || (clear_req.op == DIR_OP_CLEAR));
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  logic reused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reused_q <= 1'b0;
    end else if (cleared_valid) begin
      reused_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_both_busy : cover (busy == '1);
      c_cleared : cover (cleared_valid);
      c_reused : cover (reused_q && start_valid);
    end
  end

endmodule
