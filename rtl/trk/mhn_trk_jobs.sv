// ============================================================================
// mhn_trk_jobs.sv : Snoop job queue and job arbiter
// ============================================================================

module mhn_trk_jobs
  import mhn_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs from lookups
    input logic     job_push_valid,
    input trk_job_t job_push,

    // Tracker fields
    input logic     [NUM_TRK-1:0] entry_owner_data,
    input logic     [NUM_TRK-1:0] entry_buf_held,
    input node_id_t               entry_src_id    [NUM_TRK],
    input txn_id_t                entry_txn_id    [NUM_TRK],
    input line_t                  haz_trk_line    [NUM_TRK],

    // Back-invalidation jobs
    input  logic         binv_job_valid,
    input  trk_snp_job_t binv_job,
    output logic         binv_job_ready,

    // Snoop engine
    output logic         trk_snp_job_valid,
    output trk_snp_job_t trk_snp_job,
    input  logic         snp_trk_job_ready,

    // Queue state
    output logic               job_push_ready,
    output logic [SNP_JOB_W:0] jobs_held,
    output logic [NUM_TRK-1:0] job_head_here,
    output logic [NUM_TRK-1:0] job_sent_here
);

  trk_job_t job_head;
  logic     job_head_valid;
  logic     job_gate;
  logic     job_pop;
  logic     trk_job_valid;
  logic     binv_job_turn;
  logic     take_binv_job;

  // ==========================================================================
  // Queue
  // ==========================================================================

  mhn_fifo #(
      .WIDTH($bits(trk_job_t)),
      .DEPTH(NUM_SNP_JOBS)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push_valid),
      .push_ready(job_push_ready),
      .push_data (job_push),
      .pop_valid (job_head_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (jobs_held)
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  // A tracker snoop that may return data to home waits for its buffer line.
  // Slot jobs bypass the tracker queue, so such a wait never holds them up.
  assign job_gate          = !entry_owner_data[job_head.trk] || entry_buf_held[job_head.trk];
  assign trk_job_valid     = job_head_valid && job_gate;
  assign take_binv_job     = binv_job_valid && (!trk_job_valid || binv_job_turn);

  assign trk_snp_job_valid = trk_job_valid || binv_job_valid;
  assign job_pop           = snp_trk_job_ready && trk_job_valid && !take_binv_job;
  assign binv_job_ready    = snp_trk_job_ready && take_binv_job;

  // The two sources take turns while both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_job_turn <= 1'b0;
    end else if (snp_trk_job_ready && trk_snp_job_valid) begin
      binv_job_turn <= !take_binv_job;
    end
  end

  always_comb begin
    if (take_binv_job) begin
      trk_snp_job = binv_job;
    end else begin
      trk_snp_job.agent   = agent_of_trk(job_head.trk);
      trk_snp_job.snp_op  = job_head.snp_op;
      trk_snp_job.snp_tgt = job_head.snp_tgt;
      trk_snp_job.prior   = job_head.prior;
      trk_snp_job.req_id  = entry_src_id[job_head.trk];
      trk_snp_job.req_txn = entry_txn_id[job_head.trk];
      trk_snp_job.line    = haz_trk_line[job_head.trk];
    end
  end

  always_comb begin
    job_head_here = '0;
    job_sent_here = '0;
    job_head_here[job_head.trk] = job_head_valid;
    job_sent_here[job_head.trk] = job_pop;
  end

endmodule
