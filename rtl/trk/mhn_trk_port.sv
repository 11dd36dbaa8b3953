// ============================================================================
// mhn_trk_port.sv : Channels of the trackers to the other units
// ============================================================================

module mhn_trk_port
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // Tracker state and fields
    input logic      [ NUM_TRK-1:0] entry_idle,
    input logic      [ NUM_TRK-1:0] entry_buf_want,
    input logic      [ NUM_TRK-1:0] entry_send_want,
    input logic      [ NUM_TRK-1:0] entry_free_want,
    input logic      [ NUM_TRK-1:0] entry_ar_want,
    input logic      [ NUM_TRK-1:0] entry_aw_want,
    input buf_kind_t                entry_buf_kind    [NUM_TRK],
    input logic      [ NUM_TRK-1:0] entry_amo_want,
    input logic      [ NUM_TRK-1:0] entry_rsp_want,
    input logic      [ NUM_TRK-1:0] entry_offer_want,
    input logic      [ NUM_TRK-1:0] entry_expects_ack,
    input rsp_op_e                  entry_rsp_opcode  [NUM_TRK],
    input resp_err_e                entry_rsp_err     [NUM_TRK],
    input dbid_t                    entry_rsp_dbid    [NUM_TRK],
    input dbid_t                    entry_send_dbid   [NUM_TRK],
    input req_op_e                  entry_opcode      [NUM_TRK],
    input node_id_t                 entry_src_id      [NUM_TRK],
    input txn_id_t                  entry_txn_id      [NUM_TRK],
    input cstate_e                  entry_grant       [NUM_TRK],
    input resp_err_e                entry_data_err    [NUM_TRK],
    input logic      [ NUM_TRK-1:0] entry_buf_held,
    input logic      [DATBUF_W-1:0] entry_buf_line    [NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_operand_line[NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_send_line   [NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_free_line   [NUM_TRK],
    input trk_amo_t                 entry_amo         [NUM_TRK],
    input logic      [ NUM_TRK-1:0] entry_owner_data,
    input logic      [ NUM_TRK-1:0] entry_to_buffer,
    input logic      [ NUM_TRK-1:0] entry_want_bresp,
    input core_id_t                 entry_stash_tgt   [NUM_TRK],
    input line_t                    haz_trk_line      [NUM_TRK],

    // Events to the trackers
    output logic [NUM_TRK-1:0] job_head_here,
    output logic [NUM_TRK-1:0] job_sent_here,
    output logic [NUM_TRK-1:0] buf_granted,
    output logic [NUM_TRK-1:0] send_accepted,
    output logic [NUM_TRK-1:0] free_sent,
    output logic [NUM_TRK-1:0] ar_accepted,
    output logic [NUM_TRK-1:0] aw_accepted,
    output logic               fast_ar_accepted,
    output logic [NUM_TRK-1:0] amo_accepted,
    output logic [NUM_TRK-1:0] rsp_sent,
    output logic [NUM_TRK-1:0] offer_taken,
    output logic [NUM_TRK-1:0] answer_here,
    output logic [NUM_TRK-1:0] comp_ack_here,

    // Directory decision in D3
    input logic         dir_done,
    input logic         dir_cleared,
    input logic         dir_has_snoop,
    input trk_flow_t    dir_flow,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tracker, slot, priority and snoop fields are used here
    input dir_trk_rsp_t dir_trk_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // Lookup budget and clears
    output logic         [SNP_JOB_W:0] jobs_held,
    output logic         [   BINV_W:0] binv_jobs_held,
    output logic                       binv_clear_valid,
    output trk_dir_req_t               binv_clear_req,
    input  logic                       binv_clear_ready,

    // Back-invalidation
    input  logic                           dir_binv_start_valid,
    input  dir_binv_start_t                dir_binv_start,
    output logic            [NUM_BINV-1:0] binv_dir_busy,
    output binv_pin_t                      binv_dir_pin        [NUM_BINV],
    input  line_t                          haz_binv_line       [NUM_BINV],

    // Intake
    output logic     [NUM_TRK-1:0] trk_req_free,
    input  logic                   req_trk_rsp_valid,
    input  req_rsp_t               req_trk_rsp,
    output logic                   trk_req_rsp_ready,

    // RSP out
    output logic      rsp_out_valid,
    input  logic      rsp_out_ready,
    output rsp_flit_t rsp_out_flit,

    // RSP in
    input  logic       rsp_in_valid,
    output logic       rsp_in_ready,
    input  rsp_flit_t  rsp_in_flit,
    output logic       ack_in,
    input  logic       ack_unexp_valid,
    input  unexp_log_t ack_unexp,

    // Snoop engine
    output logic            trk_snp_job_valid,
    output trk_snp_job_t    trk_snp_job,
    input  logic            snp_trk_job_ready,
    input  logic            snp_trk_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the agent of a snoop result and the tracker of an answer are used here
    input  snp_trk_done_t   snp_trk_done,
    input  snp_trk_answer_t snp_trk_answer,
    // verilator lint_on UNUSEDSIGNAL
    output logic            trk_snp_offer_valid,
    output trk_snp_offer_t  trk_snp_offer,
    input  logic            snp_trk_offer_ready,
    input  logic            snp_trk_answer_valid,

    // Data buffer
    output logic                         trk_dat_alloc_valid,
    output agent_t                       trk_dat_alloc_agent,
    output buf_kind_t                    trk_dat_alloc_kind,
    input  logic                         dat_trk_alloc_ready,
    input  logic          [DATBUF_W-1:0] dat_trk_alloc_line,
    output logic                         trk_dat_send_valid,
    output trk_dat_send_t                trk_dat_send,
    input  logic                         dat_trk_send_ready,
    output logic                         trk_dat_free_valid,
    output logic          [DATBUF_W-1:0] trk_dat_free_line,
    input  logic                         dat_trk_evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The slots take only the agent, kind and dirty flag of an event
    input  dat_trk_evt_t                 dat_trk_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  trk_idx_t                     dat_trk_rid,
    output trk_dat_rhdr_t                trk_dat_rhdr,
    output logic                         trk_dat_amo_valid,
    output trk_dat_amo_t                 trk_dat_amo,
    input  logic                         dat_trk_amo_ready,

    // Memory master
    output logic        trk_axi_ar_valid,
    output trk_axi_ar_t trk_axi_ar,
    input  logic        axi_trk_ar_ready,
    output logic        trk_axi_aw_valid,
    output trk_axi_aw_t trk_axi_aw,
    input  logic        axi_trk_aw_ready,

    // Registers
    output logic                 trk_csr_unexp_valid,
    output unexp_log_t           trk_csr_unexp,
    output logic       [TRK_W:0] trk_csr_active
);

  // ==========================================================================
  // Intake status
  // ==========================================================================

  logic [TRK_W:0] active_count;

  assign trk_req_free = entry_idle;

  always_comb begin
    active_count = '0;
    for (int index = 0; index < NUM_TRK; index++) begin
      active_count = active_count + (TRK_W + 1)'(!entry_idle[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_csr_active <= '0;
    end else begin
      trk_csr_active <= active_count;
    end
  end

  // ==========================================================================
  // Snoop jobs
  // ==========================================================================

  trk_job_t job_push;
  logic     job_push_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Never low at a push, which the bound checker asserts
  logic     job_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  // The lookup budget keeps a slot free for every job that a lookup can make
  assign job_push_valid   = dir_done && dir_has_snoop;
  assign job_push.trk     = dir_trk_rsp.trk;
  assign job_push.snp_op  = dir_trk_rsp.flow.snp_op;
  assign job_push.snp_tgt = dir_trk_rsp.flow.snp_tgt;
  assign job_push.prior   = dir_trk_rsp.prior;

  // ==========================================================================
  // Back-invalidation slots
  // ==========================================================================

  logic                        binv_job_valid;
  trk_snp_job_t                binv_job;
  logic                        binv_job_ready;
  logic                        binv_buf_valid;
  agent_t                      binv_buf_agent;
  logic                        binv_buf_ready;
  logic                        binv_free_valid;
  logic         [DATBUF_W-1:0] binv_free_line;
  logic                        binv_free_ready;
  logic                        binv_aw_valid;
  trk_axi_aw_t                 binv_aw;
  logic                        binv_aw_ready;

  mhn_binv u_binv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dir_binv_start_valid(dir_binv_start_valid),
      .dir_binv_start      (dir_binv_start),
      .binv_dir_busy       (binv_dir_busy),
      .binv_dir_pin        (binv_dir_pin),
      .cleared_valid       (dir_cleared),
      .cleared_slot        (dir_trk_rsp.slot),
      .clear_valid         (binv_clear_valid),
      .clear_req           (binv_clear_req),
      .clear_ready         (binv_clear_ready),
      .haz_binv_line       (haz_binv_line),
      .job_valid           (binv_job_valid),
      .job                 (binv_job),
      .job_ready           (binv_job_ready),
      .jobs_held           (binv_jobs_held),
      .snp_done_valid      (snp_trk_done_valid && agent_is_binv(snp_trk_done.agent)),
      .snp_done_slot       (agent_binv(snp_trk_done.agent)),
      .buf_valid           (binv_buf_valid),
      .buf_agent           (binv_buf_agent),
      .buf_ready           (binv_buf_ready),
      .buf_line            (dat_trk_alloc_line),
      .dat_evt_valid       (dat_trk_evt_valid && agent_is_binv(dat_trk_evt.agent)),
      .dat_evt_slot        (agent_binv(dat_trk_evt.agent)),
      .dat_evt_kind        (dat_trk_evt.kind),
      .dat_evt_pass_dirty  (dat_trk_evt.pass_dirty),
      .free_valid          (binv_free_valid),
      .free_line           (binv_free_line),
      .free_ready          (binv_free_ready),
      .aw_valid            (binv_aw_valid),
      .aw                  (binv_aw),
      .aw_ready            (binv_aw_ready)
  );

  // ==========================================================================
  // Snoop jobs to the engine
  // ==========================================================================

  mhn_trk_jobs u_jobs (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_push_valid   (job_push_valid),
      .job_push         (job_push),
      .entry_owner_data (entry_owner_data),
      .entry_buf_held   (entry_buf_held),
      .entry_src_id     (entry_src_id),
      .entry_txn_id     (entry_txn_id),
      .haz_trk_line     (haz_trk_line),
      .binv_job_valid   (binv_job_valid),
      .binv_job         (binv_job),
      .binv_job_ready   (binv_job_ready),
      .trk_snp_job_valid(trk_snp_job_valid),
      .trk_snp_job      (trk_snp_job),
      .snp_trk_job_ready(snp_trk_job_ready),
      .job_push_ready   (job_push_ready),
      .jobs_held        (jobs_held),
      .job_head_here    (job_head_here),
      .job_sent_here    (job_sent_here)
  );

  // ==========================================================================
  // Buffer lines and memory
  // ==========================================================================

  mhn_trk_mem u_mem (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_head_here      (job_head_here),
      .entry_buf_want     (entry_buf_want),
      .entry_send_want    (entry_send_want),
      .entry_free_want    (entry_free_want),
      .entry_ar_want      (entry_ar_want),
      .entry_aw_want      (entry_aw_want),
      .entry_buf_line     (entry_buf_line),
      .entry_buf_kind     (entry_buf_kind),
      .entry_send_line    (entry_send_line),
      .entry_free_line    (entry_free_line),
      .entry_amo_want     (entry_amo_want),
      .entry_opcode       (entry_opcode),
      .entry_amo          (entry_amo),
      .entry_operand_line (entry_operand_line),
      .entry_send_dbid    (entry_send_dbid),
      .entry_src_id       (entry_src_id),
      .entry_txn_id       (entry_txn_id),
      .entry_grant        (entry_grant),
      .entry_data_err     (entry_data_err),
      .entry_to_buffer    (entry_to_buffer),
      .entry_want_bresp   (entry_want_bresp),
      .haz_trk_line       (haz_trk_line),
      .buf_granted        (buf_granted),
      .send_accepted      (send_accepted),
      .free_sent          (free_sent),
      .ar_accepted        (ar_accepted),
      .aw_accepted        (aw_accepted),
      .fast_ar_accepted   (fast_ar_accepted),
      .amo_accepted       (amo_accepted),
      .dir_done           (dir_done),
      .dir_flow           (dir_flow),
      .dir_trk            (dir_trk_rsp.trk),
      .binv_buf_valid     (binv_buf_valid),
      .binv_buf_agent     (binv_buf_agent),
      .binv_buf_ready     (binv_buf_ready),
      .binv_free_valid    (binv_free_valid),
      .binv_free_line     (binv_free_line),
      .binv_free_ready    (binv_free_ready),
      .binv_aw_valid      (binv_aw_valid),
      .binv_aw            (binv_aw),
      .binv_aw_ready      (binv_aw_ready),
      .trk_dat_alloc_valid(trk_dat_alloc_valid),
      .trk_dat_alloc_agent(trk_dat_alloc_agent),
      .trk_dat_alloc_kind (trk_dat_alloc_kind),
      .dat_trk_alloc_ready(dat_trk_alloc_ready),
      .trk_dat_send_valid (trk_dat_send_valid),
      .trk_dat_send       (trk_dat_send),
      .dat_trk_send_ready (dat_trk_send_ready),
      .trk_dat_free_valid (trk_dat_free_valid),
      .trk_dat_free_line  (trk_dat_free_line),
      .dat_trk_rid        (dat_trk_rid),
      .trk_dat_rhdr       (trk_dat_rhdr),
      .trk_dat_amo_valid  (trk_dat_amo_valid),
      .trk_dat_amo        (trk_dat_amo),
      .dat_trk_amo_ready  (dat_trk_amo_ready),
      .trk_axi_ar_valid   (trk_axi_ar_valid),
      .trk_axi_ar         (trk_axi_ar),
      .axi_trk_ar_ready   (axi_trk_ar_ready),
      .trk_axi_aw_valid   (trk_axi_aw_valid),
      .trk_axi_aw         (trk_axi_aw),
      .axi_trk_aw_ready   (axi_trk_aw_ready)
  );

  // ==========================================================================
  // RSP out
  // ==========================================================================

  rsp_flit_t entry_rsp_flit[NUM_TRK];

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_rsp_flit
    always_comb begin
      entry_rsp_flit[index]        = '0;
      entry_rsp_flit[index].tgt_id = entry_src_id[index];
      entry_rsp_flit[index].src_id = strap_node_id;
      entry_rsp_flit[index].txn_id = entry_txn_id[index];
      entry_rsp_flit[index].opcode = entry_rsp_opcode[index];
      entry_rsp_flit[index].dbid   = entry_rsp_dbid[index];
      entry_rsp_flit[index].resp   = entry_grant[index];
      entry_rsp_flit[index].err    = entry_rsp_err[index];
    end
  end

  mhn_trk_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .strap_node_id    (strap_node_id),
      .entry_rsp_want   (entry_rsp_want),
      .entry_rsp_flit   (entry_rsp_flit),
      .entry_rsp_sent   (rsp_sent),
      .req_trk_rsp_valid(req_trk_rsp_valid),
      .req_trk_rsp      (req_trk_rsp),
      .trk_req_rsp_ready(trk_req_rsp_ready),
      .rsp_out_valid    (rsp_out_valid),
      .rsp_out_ready    (rsp_out_ready),
      .rsp_out_flit     (rsp_out_flit)
  );

  // ==========================================================================
  // Stash offers
  // ==========================================================================

  mhn_trk_offer u_offer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .entry_offer_want    (entry_offer_want),
      .entry_stash_tgt     (entry_stash_tgt),
      .haz_trk_line        (haz_trk_line),
      .offer_taken         (offer_taken),
      .answer_here         (answer_here),
      .trk_snp_offer_valid (trk_snp_offer_valid),
      .trk_snp_offer       (trk_snp_offer),
      .snp_trk_offer_ready (snp_trk_offer_ready),
      .snp_trk_answer_valid(snp_trk_answer_valid),
      .snp_trk_answer_trk  (snp_trk_answer.trk)
  );

  // ==========================================================================
  // RSP in
  // ==========================================================================

  mhn_trk_rsp_in u_rsp_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .rsp_in_valid       (rsp_in_valid),
      .rsp_in_ready       (rsp_in_ready),
      .rsp_in_flit        (rsp_in_flit),
      .entry_expects_ack  (entry_expects_ack),
      .ack_in             (ack_in),
      .comp_ack_here      (comp_ack_here),
      .ack_unexp_valid    (ack_unexp_valid),
      .ack_unexp          (ack_unexp),
      .trk_csr_unexp_valid(trk_csr_unexp_valid),
      .trk_csr_unexp      (trk_csr_unexp)
  );

endmodule
