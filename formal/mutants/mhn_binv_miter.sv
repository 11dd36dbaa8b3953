// ============================================================================
// mhn_binv_miter.sv : Back-invalidation slots against a mutated copy
// ============================================================================

// The mutated copy is built by scripts/mutant_sby.py as mhn_gate_binv

module mhn_binv_miter
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                           dir_binv_start_valid,
    input dir_binv_start_t                dir_binv_start,
    input logic                           cleared_valid,
    input binv_idx_t                      cleared_slot,
    input logic                           clear_ready,
    input line_t                          haz_binv_line        [NUM_BINV],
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
  // The two copies
  // ==========================================================================

  `define MHN_MITER_BINV(MODULE, NAME)                                         \
  logic [NUM_BINV-1:0] NAME``_busy;                                           \
  binv_pin_t           NAME``_pin [NUM_BINV];                                 \
  logic                NAME``_clear_valid;                                    \
  trk_dir_req_t        NAME``_clear_req;                                      \
  logic                NAME``_job_valid;                                      \
  trk_snp_job_t        NAME``_job;                                            \
  logic [BINV_W:0]     NAME``_jobs_held;                                      \
  logic                NAME``_buf_valid;                                      \
  agent_t              NAME``_buf_agent;                                      \
  logic                NAME``_free_valid;                                     \
  logic [DATBUF_W-1:0] NAME``_free_line;                                      \
  logic                NAME``_aw_valid;                                       \
  trk_axi_aw_t         NAME``_aw;                                             \
  MODULE u_``NAME (                                                           \
      .clk                 (clk),                                             \
      .rst_n               (rst_n),                                           \
      .dir_binv_start_valid(dir_binv_start_valid),                            \
      .dir_binv_start      (dir_binv_start),                                  \
      .binv_dir_busy       (NAME``_busy),                                     \
      .binv_dir_pin        (NAME``_pin),                                      \
      .cleared_valid       (cleared_valid),                                   \
      .cleared_slot        (cleared_slot),                                    \
      .clear_valid         (NAME``_clear_valid),                              \
      .clear_req           (NAME``_clear_req),                                \
      .clear_ready         (clear_ready),                                     \
      .haz_binv_line       (haz_binv_line),                                   \
      .job_valid           (NAME``_job_valid),                                \
      .job                 (NAME``_job),                                      \
      .job_ready           (job_ready),                                       \
      .jobs_held           (NAME``_jobs_held),                                \
      .snp_done_valid      (snp_done_valid),                                  \
      .snp_done_slot       (snp_done_slot),                                   \
      .buf_valid           (NAME``_buf_valid),                                \
      .buf_agent           (NAME``_buf_agent),                                \
      .buf_ready           (buf_ready),                                       \
      .buf_line            (buf_line),                                        \
      .dat_evt_valid       (dat_evt_valid),                                   \
      .dat_evt_slot        (dat_evt_slot),                                    \
      .dat_evt_kind        (dat_evt_kind),                                    \
      .dat_evt_pass_dirty  (dat_evt_pass_dirty),                              \
      .free_valid          (NAME``_free_valid),                               \
      .free_line           (NAME``_free_line),                                \
      .free_ready          (free_ready),                                      \
      .aw_valid            (NAME``_aw_valid),                                 \
      .aw                  (NAME``_aw),                                       \
      .aw_ready            (aw_ready)                                         \
  );

  `MHN_MITER_BINV(mhn_binv, gold)
  `MHN_MITER_BINV(mhn_gate_binv, gate)

  // ==========================================================================
  // Directory rule
  // ==========================================================================

  // The directory starts only a slot whose busy output is low
  always_comb begin
    if (dir_binv_start_valid) begin
      assume (!gold_busy[dir_binv_start.slot]);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // A payload is compared while its valid is high. Row M035 compares only the
  // fields of the clear request that the slots assign, because its fault
  // changes the others and the directory is proved not to read them.
  trk_dir_req_t gold_clear_seen;
  trk_dir_req_t gate_clear_seen;

`ifdef MHN_MITER_CLEAR_ASSIGNED
  function automatic trk_dir_req_t clear_assigned(trk_dir_req_t request);
    trk_dir_req_t assigned;
    assigned             = '0;
    assigned.op          = request.op;
    assigned.trk         = request.trk;
    assigned.opcode      = request.opcode;
    assigned.line        = request.line;
    assigned.slot        = request.slot;
    assigned.loc         = request.loc;
    assigned.owner_valid = request.owner_valid;
    assigned.client_ack  = request.client_ack;
    return assigned;
  endfunction

  assign gold_clear_seen = clear_assigned(gold_clear_req);
  assign gate_clear_seen = clear_assigned(gate_clear_req);
`else
  assign gold_clear_seen = gold_clear_req;
  assign gate_clear_seen = gate_clear_req;
`endif

  always_comb begin
    if (rst_n) begin
      a_busy : assert (gold_busy == gate_busy);
      a_clear_valid : assert (gold_clear_valid == gate_clear_valid);
      a_job_valid : assert (gold_job_valid == gate_job_valid);
      a_jobs_held : assert (gold_jobs_held == gate_jobs_held);
      a_buf_valid : assert (gold_buf_valid == gate_buf_valid);
      a_free_valid : assert (gold_free_valid == gate_free_valid);
      a_aw_valid : assert (gold_aw_valid == gate_aw_valid);
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        assert (gold_pin[slot] == gate_pin[slot]);
      end
      if (gold_clear_valid) begin
        a_clear_req : assert (gold_clear_seen == gate_clear_seen);
      end
      if (gold_job_valid) begin
        a_job : assert (gold_job == gate_job);
      end
      if (gold_buf_valid) begin
        a_buf_agent : assert (gold_buf_agent == gate_buf_agent);
      end
      if (gold_free_valid) begin
        a_free_line : assert (gold_free_line == gate_free_line);
      end
      if (gold_aw_valid) begin
        a_aw : assert (gold_aw == gate_aw);
      end
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  // Phases and arbiters are equal in every cycle. What a start loads is equal
  // while the slot is busy, and the buffer line once the slot holds one.
  localparam logic [2:0] PhaseIdle = 3'h0;
  localparam logic [2:0] PhaseJob = 3'h2;
  localparam logic [2:0] PhaseSnoop = 3'h3;
  localparam logic [2:0] PhaseWrite = 3'h4;
  localparam logic [2:0] PhaseFree = 3'h5;

  logic [2:0] phase[NUM_BINV];

  always_comb begin
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      phase[slot] = u_gold.slot_phase[slot];
    end
  end

  always_comb begin
    if (rst_n) begin
      a_job_pointer : assert (u_gold.u_job_arb.pointer == u_gate.u_job_arb.pointer);
      a_buf_pointer : assert (u_gold.u_buf_arb.pointer == u_gate.u_buf_arb.pointer);
      a_free_pointer : assert (u_gold.u_free_arb.pointer == u_gate.u_free_arb.pointer);
      a_aw_pointer : assert (u_gold.u_aw_arb.pointer == u_gate.u_aw_arb.pointer);
      a_clear_pointer : assert (u_gold.u_clear_arb.pointer == u_gate.u_clear_arb.pointer);
      a_owner_valid : assert (u_gold.slot_owner_valid == u_gate.slot_owner_valid);
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        assert (u_gold.slot_phase[slot] == u_gate.slot_phase[slot]);
        assert (u_gold.slot_loc[slot] == u_gate.slot_loc[slot]);
        assert (u_gold.busy_q[slot] == (phase[slot] != PhaseIdle));
        if (phase[slot] != PhaseIdle) begin
          assert (u_gold.slot_dirty[slot] == u_gate.slot_dirty[slot]);
          assert (u_gold.slot_state[slot] == u_gate.slot_state[slot]);
          assert (u_gold.slot_owner[slot] == u_gate.slot_owner[slot]);
          assert (u_gold.slot_owner_ack[slot] == u_gate.slot_owner_ack[slot]);
        end
        if ((phase[slot] == PhaseWrite) || (phase[slot] == PhaseFree) ||
            (((phase[slot] == PhaseJob) || (phase[slot] == PhaseSnoop)) &&
             (u_gold.slot_state[slot].fmt == FMT_EX))) begin
          assert (u_gold.slot_buf_line[slot] == u_gate.slot_buf_line[slot]);
        end
      end
    end
  end

endmodule
