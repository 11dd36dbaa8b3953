// ============================================================================
// mhn_trk_chk.sv : Assertions bound to mhn_trk
// ============================================================================

module mhn_trk_chk
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input req_trk_alloc_t                 req_trk_alloc,
    input logic           [  NUM_TRK-1:0] trk_req_free,
    input logic                           req_trk_rsp_valid,
    input logic                           trk_req_rsp_ready,
    input logic                           rsp_out_valid,
    input logic                           rsp_out_ready,
    input rsp_flit_t                      rsp_out_flit,
    input logic                           rsp_in_ready,
    input logic                           trk_dir_req_valid,
    input logic                           dir_trk_req_ready,
    input logic                           trk_dir_kill,
    input logic                           dir_trk_rsp_valid,
    input dir_trk_rsp_t                   dir_trk_rsp,
    input trk_lock_t                      trk_dir_lock       [NUM_TRK],
    input logic                           trk_snp_job_valid,
    input logic           [  SNP_JOB_W:0] snp_trk_free_jobs,
    input logic                           snp_trk_done_valid,
    input snp_trk_done_t                  snp_trk_done,
    input logic                           trk_dat_alloc_valid,
    input logic                           trk_dat_send_valid,
    input logic                           trk_dat_free_valid,
    input logic                           trk_axi_ar_valid,
    input logic                           trk_axi_aw_valid,
    input logic                           trk_csr_unexp_valid,
    input logic           [      TRK_W:0] trk_csr_active,
    input trk_phase_e                     entry_phase        [NUM_TRK],
    input logic           [  NUM_TRK-1:0] entry_release,
    input logic                           job_push_valid,
    input logic                           job_push_ready,
    input logic           [  SNP_JOB_W:0] jobs_held,
    input logic           [SNP_JOB_W+1:0] lookups_out
);

  logic [NUM_TRK-1:0] in_flow;
  logic [NUM_TRK-1:0] locked;

  always_comb begin
    for (int index = 0; index < NUM_TRK; index++) begin
      in_flow[index] = (entry_phase[index] == PH_FLOW);
      locked[index]  = trk_dir_lock[index].loc.valid;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rsp_out_valid && !rsp_in_ready &&
      !trk_snp_job_valid && !trk_dat_alloc_valid && !trk_dat_send_valid && !trk_dat_free_valid &&
      !trk_axi_aw_valid && !trk_csr_unexp_valid);
  a_rsp_in_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) |-> rsp_in_ready);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_rsp_out_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_out_valid && !rsp_out_ready |=> rsp_out_valid && $stable(
      rsp_out_flit
  ));
  a_intake_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_req_rsp_ready |-> req_trk_rsp_valid);
  a_kill_after_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_dir_kill |-> $past(
      trk_dir_req_valid && dir_trk_req_ready
  ));

  // ==========================================================================
  // Trackers
  // ==========================================================================

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_trk_alloc.valid |-> trk_req_free[req_trk_alloc.trk]);
  a_dir_rsp_in_dir :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid |-> entry_phase[dir_trk_rsp.trk] == PH_DIR);
  a_snp_done_in_flow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_trk_done_valid |-> in_flow[snp_trk_done.trk]);
  a_release_in_flow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (entry_release & ~in_flow) == '0);
  a_lock_in_flow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (locked & ~in_flow) == '0);
  a_free_is_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_csr_active <= (TRK_W + 1)'(NUM_TRK));

  // ==========================================================================
  // Snoop job budget
  // ==========================================================================

  a_job_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) job_push_valid |-> job_push_ready);
  a_lookup_budget :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid |-> (lookups_out + (SNP_JOB_W + 2)'(jobs_held)) <
      (SNP_JOB_W + 2)'(snp_trk_free_jobs));
  a_lookups_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lookups_out <= (SNP_JOB_W + 2)'(NUM_SNP_JOBS));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        trk_req_free,
        rsp_out_valid,
        trk_dir_req_valid,
        trk_dir_kill,
        trk_snp_job_valid,
        trk_dat_alloc_valid,
        trk_dat_send_valid,
        trk_dat_free_valid,
        trk_axi_ar_valid,
        trk_axi_aw_valid,
        trk_csr_unexp_valid,
        trk_csr_active
      }
  ));

endmodule

bind mhn_trk mhn_trk_chk u_mhn_trk_chk (
    .*,
    .lookups_out(u_lookup.lookups_out_q)
);
