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
    input logic                               clk,
    input logic                               rst_n,
    input logic                               trk_snp_job_valid,
    input trk_snp_job_t                       trk_snp_job,
    input logic                               snp_trk_job_ready,
    input logic            [     SNP_JOB_W:0] snp_trk_free_jobs,
    input logic                               snp_out_valid,
    input logic                               snp_out_ready,
    input snp_flit_t                          snp_out_flit,
    input logic                               snp_trk_done_valid,
    input logic            [NUM_SNP_JOBS-1:0] slot_free,
    input logic            [NUM_SNP_JOBS-1:0] slot_request,
    input logic                               emit_fire,
    input logic                               emit_offline,
    input logic            [ COUNT_WIDTH-1:0] slot_count              [NUM_SNP_JOBS],
    input logic            [NUM_SNP_JOBS-1:0] rsp_hit,
    input logic            [NUM_SNP_JOBS-1:0] dat_hit,
    input logic                               job_fire,
    input logic            [   SNP_JOB_W-1:0] alloc_slot,
    input logic                               dat_trk_evt_valid,
    input dat_trk_evt_t                       dat_trk_evt,
    input logic                               snp_trk_evt_valid,
    input logic                               snp_csr_unexp_data_valid,
    input logic                               trk_snp_offer_valid,
    input trk_snp_offer_t                     trk_snp_offer,
    input logic                               snp_trk_offer_ready,
    input logic                               snp_trk_answer_valid,
    input snp_trk_answer_t                    snp_trk_answer,
    input logic                               snp_csr_stash_offer,
    input logic                               snp_csr_stash_accept,
    input logic                               snp_csr_stash_decline,
    input logic                               offer_load,
    input logic                               offer_send,
    input logic                               offer_sent,
    input logic            [     NUM_TRK-1:0] offer_open
);

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !snp_trk_job_ready && !snp_out_valid && !snp_trk_done_valid &&
      !snp_trk_offer_ready && !snp_trk_answer_valid && (offer_open == '0));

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
  // A target found offline is passed over without SNP out
  a_emit_only_when_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      emit_fire && !emit_offline |-> (!snp_out_valid || snp_out_ready) && !offer_load);
  a_emit_has_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) emit_fire |-> (slot_request != '0));
  a_offer_only_when_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      offer_load |-> !snp_out_valid || snp_out_ready);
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

  // Snoop of each slot, taken at intake
  snp_op_e slot_op[NUM_SNP_JOBS];

  always_ff @(posedge clk) begin
    if (job_fire) begin
      slot_op[alloc_slot] <= trk_snp_job.snp_op;
    end
  end

  // Snoop data answers SnpOnce, SnpSharedFwd and SnpUnique alone. Data that
  // answers no snoop reaches no tracker and is reported.
  for (genvar slot = 0; slot < NUM_SNP_JOBS; slot++) begin : gen_data
    a_data_allowed :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        dat_hit[slot] |-> slot_op[slot] inside {SNP_ONCE, SNP_SHARED_FWD, SNP_UNIQUE});
  end
  a_stray_data_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_trk_evt_valid && (dat_trk_evt.kind == DEV_SNOOP_DATA) && (dat_hit == '0) |->
      !snp_trk_evt_valid && snp_csr_unexp_data_valid);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {snp_trk_job_ready, snp_trk_free_jobs, snp_out_valid, snp_trk_done_valid, job_fire}
  ));
  a_offer_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        snp_trk_offer_ready,
        snp_trk_answer_valid,
        snp_csr_stash_offer,
        snp_csr_stash_accept,
        snp_csr_stash_decline,
        offer_open
      }
  ));

  // ==========================================================================
  // Stash offers
  // ==========================================================================

  // Offers of each tracker from intake to answer, their targets, and whether
  // the SnpStash has left
  logic     [NUM_TRK-1:0] offer_owed;
  logic     [NUM_TRK-1:0] offer_flit_sent;
  core_id_t               offer_target    [NUM_TRK];
  logic                   offer_intake;
  logic                   stash_flit_sent;
  trk_idx_t               stash_flit_trk;

  assign offer_intake    = trk_snp_offer_valid && snp_trk_offer_ready;
  assign stash_flit_sent = snp_out_valid && snp_out_ready && (snp_out_flit.opcode == SNP_STASH);
  assign stash_flit_trk  = trk_idx_t'(snp_out_flit.txn_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_owed      <= '0;
      offer_flit_sent <= '0;
    end else begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (snp_trk_answer_valid && (snp_trk_answer.trk == trk_idx_t'(trk))) begin
          offer_owed[trk]      <= 1'b0;
          offer_flit_sent[trk] <= 1'b0;
        end
        if (stash_flit_sent && (stash_flit_trk == trk_idx_t'(trk))) begin
          offer_flit_sent[trk] <= 1'b1;
        end
        if (offer_intake && (trk_snp_offer.trk == trk_idx_t'(trk))) begin
          offer_owed[trk]   <= 1'b1;
          offer_target[trk] <= trk_snp_offer.tgt;
        end
      end
    end
  end

  // Offer handshake
  a_offer_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_snp_offer_valid && !snp_trk_offer_ready |=> trk_snp_offer_valid && $stable(
      trk_snp_offer
  ));
  a_offer_single :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      offer_intake |-> !offer_owed[trk_snp_offer.trk]);

  // A SnpStash goes to the target of its offer once, with no forwarding fields
  a_stash_target :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_out_valid && (snp_out_flit.opcode == SNP_STASH) |->
      (snp_out_flit.txn_id < txn_id_t'(NUM_TRK)) && offer_owed[stash_flit_trk] &&
      (snp_out_flit.tgt_id == node_id_t'(offer_target[stash_flit_trk])) &&
      (snp_out_flit.fwd_nid == '0) && (snp_out_flit.fwd_txn_id == '0));
  a_stash_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      stash_flit_sent |-> !offer_flit_sent[stash_flit_trk]);
  a_stash_offer_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> snp_csr_stash_offer == $past(
      stash_flit_sent
  ));

  // One answer per offer, an accept only after the SnpStash has left
  a_answer_owed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_trk_answer_valid |-> offer_owed[snp_trk_answer.trk]);
  a_accept_after_flit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_trk_answer_valid && snp_trk_answer.accept |-> offer_flit_sent[snp_trk_answer.trk]);
  a_open_owed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (offer_open & ~(offer_owed & offer_flit_sent)) == '0);

  // Counter pulses go with answers of sent offers only
  a_accept_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_csr_stash_accept == (snp_trk_answer_valid && snp_trk_answer.accept));
  a_decline_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_csr_stash_decline == (snp_trk_answer_valid && !snp_trk_answer.accept &&
                                offer_flit_sent[snp_trk_answer.trk]));
  a_send_is_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) offer_send |-> offer_load);
  a_sent_is_stash :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) offer_sent == stash_flit_sent);

  // A tracker with an open offer has no snoop job, so a snoop response to
  // it can only answer the offer
  a_offer_job_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) job_fire && !agent_is_binv(
      trk_snp_job.agent
  ) |-> !offer_owed[agent_trk(
      trk_snp_job.agent
  )]);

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
