// ============================================================================
// mhn_snp_chk.sv : Assertions bound to mhn_snp
// ============================================================================

module mhn_snp_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int COUNT_WIDTH = $clog2(NUM_CORES + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         trk_snp_job_valid,
    input logic                         snp_trk_job_ready,
    input logic      [     SNP_JOB_W:0] snp_trk_free_jobs,
    input logic                         snp_out_valid,
    input logic                         snp_out_ready,
    input snp_flit_t                    snp_out_flit,
    input logic                         snp_trk_done_valid,
    input logic      [NUM_SNP_JOBS-1:0] slot_free,
    input logic      [NUM_SNP_JOBS-1:0] slot_request,
    input logic                         emit_fire,
    input logic      [ COUNT_WIDTH-1:0] slot_count        [NUM_SNP_JOBS],
    input logic      [NUM_SNP_JOBS-1:0] rsp_hit,
    input logic      [NUM_SNP_JOBS-1:0] dat_hit,
    input logic                         job_fire
);

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !snp_trk_job_ready && !snp_out_valid && !snp_trk_done_valid);

  // Free count and ready
  a_free_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> snp_trk_free_jobs == (SNP_JOB_W + 1)'($countones(
      slot_free
  )));
  a_ready_from_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_trk_job_ready == (snp_trk_free_jobs != '0));

  // SNP out holds its flit until taken
  a_snp_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_out_valid && !snp_out_ready |=> snp_out_valid && $stable(
      snp_out_flit
  ));
  a_emit_only_when_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      emit_fire |-> (!snp_out_valid || snp_out_ready) && (slot_request != '0));
  a_snoop_to_core :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_out_valid |-> snp_out_flit.tgt_id < node_id_t'(NUM_CORES));
  a_snoop_txn_agent :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) snp_out_valid |-> snp_txn_known(
      snp_out_flit.txn_id
  ));

  // Counting: a response lands on one slot at most
  a_rsp_one_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(rsp_hit));
  a_dat_one_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(dat_hit));
  for (genvar slot = 0; slot < NUM_SNP_JOBS; slot++) begin : gen_slot
    a_count_range :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        slot_count[slot] <= COUNT_WIDTH'(NUM_CORES));
  end

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {snp_trk_job_ready, snp_trk_free_jobs, snp_out_valid, snp_trk_done_valid, job_fire}
  ));

  // ==========================================================================
  // Slot occupancy report
  // ==========================================================================

  // A slot that is busy and has no snoop left to send is held only for its
  // responses. Lookups start against the free count, so these are the cycles
  // that releasing a slot at its last snoop could give back.
  longint unsigned cycles = 0;
  longint unsigned jobs = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned held_cycles = 0;
  longint unsigned full_cycles = 0;
  longint unsigned full_held_cycles = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      int busy;
      int held;
      busy = $countones(~slot_free);
      held = $countones(~slot_free & ~slot_request);
      cycles += 1;
      jobs += longint'(job_fire);
      busy_cycles += longint'(busy);
      held_cycles += longint'(held);
      if (snp_trk_free_jobs == '0) begin
        full_cycles += 1;
        if (held != 0) full_held_cycles += 1;
      end
    end
  end

  final begin
    if (cycles != 0) begin
      $display("[perf] %m: %0d cycles, %0d snoop jobs, mean busy slots %0.2f", cycles, jobs,
               real'(busy_cycles) / real'(cycles));
      $display("[perf] %m: mean slots held after their last snoop %0.2f",
               real'(held_cycles) / real'(cycles));
      $display("[perf] %m: %0d cycles with no free slot, %0d of them with a slot held",
               full_cycles, full_held_cycles);
    end
  end

endmodule

bind mhn_snp mhn_snp_chk u_mhn_snp_chk (.*);
