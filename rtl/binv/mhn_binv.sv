// ============================================================================
// mhn_binv.sv : Back-invalidation slots
// ============================================================================

module mhn_binv
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Directory
    input  logic                           dir_binv_start_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The line goes to mhn_haz, and the location tells a way from an entry
    input  dir_binv_start_t                dir_binv_start,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [NUM_BINV-1:0] binv_dir_busy,
    output binv_pin_t                      binv_dir_pin        [NUM_BINV],
    input  logic                           cleared_valid,
    input  binv_idx_t                      cleared_slot,
    output logic                           clear_valid,
    output trk_dir_req_t                   clear_req,
    input  logic                           clear_ready,

    // Line of every slot, held in mhn_haz
    input line_t haz_binv_line[NUM_BINV],

    // Snoop engine
    output logic                    job_valid,
    output trk_snp_job_t            job,
    input  logic                    job_ready,
    output logic         [BINV_W:0] jobs_held,
    input  logic                    snp_done_valid,
    input  binv_idx_t               snp_done_slot,

    // Data buffer
    output logic                     buf_valid,
    output agent_t                   buf_agent,
    input  logic                     buf_ready,
    input  logic      [DATBUF_W-1:0] buf_line,
    input  logic                     dat_evt_valid,
    input  binv_idx_t                dat_evt_slot,
    input  dat_evt_e                 dat_evt_kind,
    input  logic                     dat_evt_pass_dirty,
    output logic                     free_valid,
    output logic      [DATBUF_W-1:0] free_line,
    input  logic                     free_ready,

    // Memory master
    output logic        aw_valid,
    output trk_axi_aw_t aw,
    input  logic        aw_ready
);

  // ==========================================================================
  // Slot phases
  // ==========================================================================

  typedef enum logic [2:0] {
    SLOT_IDLE     = 3'h0,
    SLOT_BUFFER   = 3'h1,
    SLOT_JOB      = 3'h2,
    SLOT_SNOOP    = 3'h3,
    SLOT_WRITE    = 3'h4,
    SLOT_FREE     = 3'h5,
    SLOT_CLEAR    = 3'h6,
    SLOT_CLEARING = 3'h7
  } slot_phase_e;

  slot_phase_e                slot_phase       [NUM_BINV];
  state_t                     slot_state       [NUM_BINV];
  loc_t                       slot_loc         [NUM_BINV];
  trk_idx_t                   slot_owner       [NUM_BINV];
  logic        [NUM_BINV-1:0] slot_owner_valid;
  // A CompAck entry's re-install can own a slot, and its CLEARED goes back to it
  logic        [NUM_BINV-1:0] slot_owner_ack;
  logic        [NUM_BINV-1:0] slot_dirty;
  logic        [DATBUF_W-1:0] slot_buf_line    [NUM_BINV];
  logic        [NUM_BINV-1:0] busy_q;

  // Requests of the slots and their grants
  logic        [NUM_BINV-1:0] want_job;
  logic        [NUM_BINV-1:0] want_buf;
  logic        [NUM_BINV-1:0] want_aw;
  logic        [NUM_BINV-1:0] want_free;
  logic        [NUM_BINV-1:0] want_clear;
  logic        [NUM_BINV-1:0] grant_job;
  logic        [NUM_BINV-1:0] grant_buf;
  logic        [NUM_BINV-1:0] grant_aw;
  logic        [NUM_BINV-1:0] grant_free;
  logic        [NUM_BINV-1:0] grant_clear;
  binv_idx_t                  job_index;
  binv_idx_t                  buf_index;
  binv_idx_t                  aw_index;
  binv_idx_t                  free_index;
  binv_idx_t                  clear_index;
  logic                       job_fire;
  logic                       buf_fire;
  logic                       aw_fire;
  logic                       free_fire;
  logic                       clear_fire;

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_slot
    logic        start_here;
    logic        cleared_here;
    logic        done_here;
    logic        data_here;
    logic        owner_ex;
    logic        no_target;
    slot_phase_e phase_next;

    assign start_here = dir_binv_start_valid && (dir_binv_start.slot == binv_idx_t'(slot));
    assign cleared_here = cleared_valid && (cleared_slot == binv_idx_t'(slot));
    assign done_here = snp_done_valid && (snp_done_slot == binv_idx_t'(slot));
    assign data_here    = dat_evt_valid && (dat_evt_slot == binv_idx_t'(slot)) &&
        (dat_evt_kind == DEV_SNOOP_DATA);
    assign owner_ex = (dir_binv_start.state.fmt == FMT_EX);
    assign no_target = (dir_binv_start.state.fmt == FMT_INV);

    assign want_job[slot] = (slot_phase[slot] == SLOT_JOB);
    assign want_buf[slot] = (slot_phase[slot] == SLOT_BUFFER);
    assign want_aw[slot] = (slot_phase[slot] == SLOT_WRITE);
    assign want_free[slot] = (slot_phase[slot] == SLOT_FREE);
    assign want_clear[slot] = (slot_phase[slot] == SLOT_CLEAR);

    // An owner may answer with dirty data, so its line is reserved first
    always_comb begin
      phase_next = slot_phase[slot];
      unique case (slot_phase[slot])
        SLOT_IDLE: begin
          if (start_here) begin
            if (no_target) begin
              phase_next = SLOT_CLEAR;
            end else begin
              phase_next = owner_ex ? SLOT_BUFFER : SLOT_JOB;
            end
          end
        end
        SLOT_BUFFER: begin
          if (grant_buf[slot] && buf_fire) begin
            phase_next = SLOT_JOB;
          end
        end
        SLOT_JOB: begin
          if (grant_job[slot] && job_fire) begin
            phase_next = SLOT_SNOOP;
          end
        end
        SLOT_SNOOP: begin
          if (done_here) begin
            if (slot_state[slot].fmt != FMT_EX) begin
              phase_next = SLOT_CLEAR;
            end else begin
              phase_next = (slot_dirty[slot] || data_here && dat_evt_pass_dirty) ? SLOT_WRITE :
                  SLOT_FREE;
            end
          end
        end
        SLOT_WRITE: begin
          if (grant_aw[slot] && aw_fire) begin
            phase_next = SLOT_FREE;
          end
        end
        SLOT_FREE: begin
          if (grant_free[slot] && free_fire) begin
            phase_next = SLOT_CLEAR;
          end
        end
        SLOT_CLEAR: begin
          if (grant_clear[slot] && clear_fire) begin
            phase_next = SLOT_CLEARING;
          end
        end
        SLOT_CLEARING: begin
          if (cleared_here) begin
            phase_next = SLOT_IDLE;
          end
        end
        default: phase_next = SLOT_IDLE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_phase[slot]       <= SLOT_IDLE;
        busy_q[slot]           <= 1'b0;
        slot_dirty[slot]       <= 1'b0;
        slot_owner_valid[slot] <= 1'b0;
        slot_loc[slot]         <= '0;
      end else begin
        slot_phase[slot] <= phase_next;
        busy_q[slot]     <= (phase_next != SLOT_IDLE);
        if (start_here) begin
          slot_dirty[slot]       <= 1'b0;
          slot_owner_valid[slot] <= dir_binv_start.owner_valid;
          slot_loc[slot]         <= dir_binv_start.loc;
        end else if (data_here && dat_evt_pass_dirty) begin
          slot_dirty[slot] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start_here) begin
        slot_state[slot] <= dir_binv_start.state;
        slot_owner[slot] <= dir_binv_start.owner;
        slot_owner_ack[slot] <= dir_binv_start.owner_ack;
      end
      if (grant_buf[slot] && buf_fire) begin
        slot_buf_line[slot] <= buf_line;
      end
    end

    assign binv_dir_pin[slot].valid = busy_q[slot];
    assign binv_dir_pin[slot].loc   = slot_loc[slot];
    assign binv_dir_pin[slot].set   = line_set(haz_binv_line[slot]);
  end

  assign binv_dir_busy = busy_q;

  // ==========================================================================
  // Snoop jobs
  // ==========================================================================

  mhn_rr_arb #(
      .N(NUM_BINV)
  ) u_job_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_job),
      .advance    (job_fire),
      .grant_valid(job_valid),
      .grant      (grant_job),
      .grant_index(job_index)
  );

  assign job_fire = job_valid && job_ready;

  // Jobs not yet with the engine, for the lookup budget
  always_comb begin
    jobs_held = '0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      jobs_held = jobs_held + (BINV_W + 1)'(want_buf[slot] || want_job[slot]);
    end
  end

  // SnpUnique to an owner, SnpInvalidate to every holder of a shared state
  always_comb begin
    job.agent   = agent_of_binv(job_index);
    job.prior   = slot_state[job_index];
    job.req_id  = '0;
    job.req_txn = '0;
    job.line    = haz_binv_line[job_index];
    if (slot_state[job_index].fmt == FMT_EX) begin
      job.snp_op  = SNP_UNIQUE;
      job.snp_tgt = TGT_OWNER;
    end else begin
      job.snp_op  = SNP_INVALIDATE;
      job.snp_tgt = TGT_ALL;
    end
  end

  // ==========================================================================
  // Buffer lines
  // ==========================================================================

  mhn_rr_arb #(
      .N(NUM_BINV)
  ) u_buf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_buf),
      .advance    (buf_fire),
      .grant_valid(buf_valid),
      .grant      (grant_buf),
      .grant_index(buf_index)
  );

  assign buf_fire  = buf_valid && buf_ready;
  assign buf_agent = agent_of_binv(buf_index);

  mhn_rr_arb #(
      .N(NUM_BINV)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_free),
      .advance    (free_fire),
      .grant_valid(free_valid),
      .grant      (grant_free),
      .grant_index(free_index)
  );

  assign free_fire = free_valid && free_ready;
  assign free_line = slot_buf_line[free_index];

  // ==========================================================================
  // Memory writes
  // ==========================================================================

  // Nobody waits for the BRESP, so an error is only logged by mhn_axi
  mhn_rr_arb #(
      .N(NUM_BINV)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_aw),
      .advance    (aw_fire),
      .grant_valid(aw_valid),
      .grant      (grant_aw),
      .grant_index(aw_index)
  );

  assign aw_fire       = aw_valid && aw_ready;
  assign aw.agent      = agent_of_binv(aw_index);
  assign aw.line       = haz_binv_line[aw_index];
  assign aw.buf_line   = slot_buf_line[aw_index];
  assign aw.want_bresp = 1'b0;

  // ==========================================================================
  // Clear operations
  // ==========================================================================

  mhn_rr_arb #(
      .N(NUM_BINV)
  ) u_clear_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (want_clear),
      .advance    (clear_fire),
      .grant_valid(clear_valid),
      .grant      (grant_clear),
      .grant_index(clear_index)
  );

  assign clear_fire = clear_valid && clear_ready;

  always_comb begin
    clear_req             = '0;
    clear_req.op          = DIR_OP_CLEAR;
    clear_req.trk         = slot_owner[clear_index];
    clear_req.opcode      = REQ_READ_SHARED;
    clear_req.line        = haz_binv_line[clear_index];
    clear_req.slot        = clear_index;
    clear_req.loc         = slot_loc[clear_index];
    clear_req.owner_valid = slot_owner_valid[clear_index];
    clear_req.client_ack  = slot_owner_ack[clear_index];
  end

endmodule
