// ============================================================================
// mhn_trk_wake_own.sv : Proof harness of the port bound after a wake-up
// ============================================================================

module mhn_trk_wake_own
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                       alloc_valid,
    input trk_idx_t                   alloc_trk,
    input req_op_e                    alloc_opcode,
    input node_id_t                   alloc_src_id,
    input line_t                      alloc_line,
    input logic                       haz_trk_chained,
    input logic         [NUM_TRK-1:0] entry_lookup_new,
    input logic         [NUM_TRK-1:0] entry_lookup_prio,
    input req_op_e                    entry_opcode       [NUM_TRK],
    input node_id_t                   entry_src_id       [NUM_TRK],
    input line_t                      haz_trk_line       [NUM_TRK],
    input dir_op_e                    entry_dir_op       [NUM_TRK],
    input state_t                     entry_state        [NUM_TRK],
    input logic                       ack_reinstall_valid,
    input ack_idx_t                   ack_reinstall_entry,
    input line_t                      ack_reinstall_line,
    input state_t                     ack_reinstall_state,
    input logic                       clear_valid,
    input trk_dir_req_t               clear_req,
    input logic         [SNP_JOB_W:0] snp_trk_free_jobs,
    input logic         [SNP_JOB_W:0] jobs_held,
    input logic         [   BINV_W:0] binv_jobs_held,
    input logic                       dir_trk_req_ready,
    input logic                       dir_trk_rsp_valid,
    input dir_res_e                   dir_trk_rsp_result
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

  logic                       alloc_lookup_accepted;
  logic         [NUM_TRK-1:0] entry_lookup_accepted;
  logic                       ack_reinstall_ready;
  logic                       clear_ready;
  logic                       trk_dir_req_valid;
  trk_dir_req_t               trk_dir_req;
  logic                       trk_dir_kill;

  mhn_trk_lookup u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (alloc_valid),
      .alloc_trk            (alloc_trk),
      .alloc_opcode         (alloc_opcode),
      .alloc_src_id         (alloc_src_id),
      .alloc_line           (alloc_line),
      .haz_trk_chained      (haz_trk_chained),
      .alloc_lookup_accepted(alloc_lookup_accepted),
      .entry_lookup_new     (entry_lookup_new),
      .entry_lookup_prio    (entry_lookup_prio),
      .entry_opcode         (entry_opcode),
      .entry_src_id         (entry_src_id),
      .haz_trk_line         (haz_trk_line),
      .entry_dir_op         (entry_dir_op),
      .entry_state          (entry_state),
      .entry_lookup_accepted(entry_lookup_accepted),
      .ack_reinstall_valid  (ack_reinstall_valid),
      .ack_reinstall_entry  (ack_reinstall_entry),
      .ack_reinstall_line   (ack_reinstall_line),
      .ack_reinstall_state  (ack_reinstall_state),
      .ack_reinstall_ready  (ack_reinstall_ready),
      .clear_valid          (clear_valid),
      .clear_req            (clear_req),
      .clear_ready          (clear_ready),
      .snp_trk_free_jobs    (snp_trk_free_jobs),
      .jobs_held            (jobs_held),
      .binv_jobs_held       (binv_jobs_held),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp_result   (dir_trk_rsp_result)
  );

  // ==========================================================================
  // Trackers
  // ==========================================================================

  // A woken tracker keeps its request until it is accepted, which the bound
  // checker of mhn_trk checks in simulation
  logic [NUM_TRK-1:0] prio_q;
  logic [NUM_TRK-1:0] accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_q     <= '0;
      accepted_q <= '0;
    end else begin
      prio_q     <= entry_lookup_prio;
      accepted_q <= entry_lookup_accepted;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((prio_q & ~accepted_q & ~entry_lookup_prio) == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Lookups of other trackers accepted while one waits with a woken request
  logic [TRK_W:0] passed_by[NUM_TRK];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_TRK; index++) begin
        passed_by[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_TRK; index++) begin
        if (!entry_lookup_prio[index] || entry_lookup_accepted[index]) begin
          passed_by[index] <= '0;
        end else if (entry_lookup_accepted != '0) begin
          passed_by[index] <= passed_by[index] + 1'b1;
        end
      end
    end
  end

  // The lookups still able to pass a waiting tracker are those between the
  // arbiter pointer and the tracker, going round. The bound below holds this
  // count too, so that it closes by induction.
  function automatic int ahead(int pointer, int index);
    return (pointer <= index) ? (index - pointer) : (NUM_TRK - pointer + index);
  endfunction

  logic [NUM_TRK-1:0] bound_kept;

  always_comb begin
    for (int index = 0; index < NUM_TRK; index++) begin
      bound_kept[index] = !entry_lookup_prio[index] ||
          ((int'(passed_by[index]) + ahead(int'(u_lookup.u_arb.pointer), index)) <= NUM_TRK - 1);
    end
  end

  // A woken tracker is passed by at most NUM_TRK - 1 lookups of others
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_passed_bound : assert (bound_kept == '1);
      a_pointer_range : assert (int'(u_lookup.u_arb.pointer) <= NUM_TRK);
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_passed_most : cover (passed_by[NUM_TRK-1] == (TRK_W + 1)'(NUM_TRK - 1));
    end
  end

endmodule
