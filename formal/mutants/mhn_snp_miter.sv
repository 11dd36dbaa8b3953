// ============================================================================
// mhn_snp_miter.sv : Snoop engine against a mutated copy
// ============================================================================

// The mutated copy is built by scripts/mutant_sby.py as mhn_gate_snp

module mhn_snp_miter
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input slice_idx_t                     strap_slice_idx,
    input node_id_t                       strap_node_id,
    input logic                           trk_snp_job_valid,
    input trk_snp_job_t                   trk_snp_job,
    input logic                           snp_out_ready,
    input logic                           rsp_in_valid,
    input rsp_flit_t                      rsp_in_flit,
    input logic                           dat_trk_evt_valid,
    input dat_trk_evt_t                   dat_trk_evt,
    input node_id_t                       dat_snp_evt_src_id,
    input logic                           trk_snp_offer_valid,
    input trk_snp_offer_t                 trk_snp_offer,
    input logic           [NUM_CORES-1:0] csr_offline_mask,
    input logic                           csr_stash_en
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

  `define MHN_MITER_SNP(MODULE, NAME)                                          \
  logic                 NAME``_job_ready;                                     \
  logic [SNP_JOB_W:0]   NAME``_free_jobs;                                     \
  logic                 NAME``_out_valid;                                     \
  snp_flit_t            NAME``_out_flit;                                      \
  logic                 NAME``_evt_valid;                                     \
  logic                 NAME``_done_valid;                                    \
  snp_trk_done_t        NAME``_done;                                          \
  logic                 NAME``_offer_ready;                                   \
  logic                 NAME``_answer_valid;                                  \
  snp_trk_answer_t      NAME``_answer;                                        \
  logic                 NAME``_stash_offer;                                   \
  logic                 NAME``_stash_accept;                                  \
  logic                 NAME``_stash_decline;                                 \
  logic                 NAME``_unexp_valid;                                   \
  unexp_log_t           NAME``_unexp;                                         \
  logic                 NAME``_unexp_data_valid;                              \
  unexp_log_t           NAME``_unexp_data;                                    \
  MODULE u_``NAME (                                                           \
      .clk                     (clk),                                         \
      .rst_n                   (rst_n),                                       \
      .strap_slice_idx         (strap_slice_idx),                             \
      .strap_node_id           (strap_node_id),                               \
      .trk_snp_job_valid       (trk_snp_job_valid),                           \
      .trk_snp_job             (trk_snp_job),                                 \
      .snp_trk_job_ready       (NAME``_job_ready),                            \
      .snp_trk_free_jobs       (NAME``_free_jobs),                            \
      .snp_out_valid           (NAME``_out_valid),                            \
      .snp_out_ready           (snp_out_ready),                               \
      .snp_out_flit            (NAME``_out_flit),                             \
      .rsp_in_valid            (rsp_in_valid),                                \
      .rsp_in_flit             (rsp_in_flit),                                 \
      .dat_trk_evt_valid       (dat_trk_evt_valid),                           \
      .dat_trk_evt             (dat_trk_evt),                                 \
      .dat_snp_evt_src_id      (dat_snp_evt_src_id),                          \
      .snp_trk_evt_valid       (NAME``_evt_valid),                            \
      .snp_trk_done_valid      (NAME``_done_valid),                           \
      .snp_trk_done            (NAME``_done),                                 \
      .trk_snp_offer_valid     (trk_snp_offer_valid),                         \
      .trk_snp_offer           (trk_snp_offer),                               \
      .snp_trk_offer_ready     (NAME``_offer_ready),                          \
      .snp_trk_answer_valid    (NAME``_answer_valid),                         \
      .snp_trk_answer          (NAME``_answer),                               \
      .csr_offline_mask        (csr_offline_mask),                            \
      .csr_stash_en            (csr_stash_en),                                \
      .snp_csr_stash_offer     (NAME``_stash_offer),                          \
      .snp_csr_stash_accept    (NAME``_stash_accept),                         \
      .snp_csr_stash_decline   (NAME``_stash_decline),                        \
      .snp_csr_unexp_valid     (NAME``_unexp_valid),                          \
      .snp_csr_unexp           (NAME``_unexp),                                \
      .snp_csr_unexp_data_valid(NAME``_unexp_data_valid),                     \
      .snp_csr_unexp_data      (NAME``_unexp_data)                            \
  );

  `MHN_MITER_SNP(mhn_snp, gold)
  `MHN_MITER_SNP(mhn_gate_snp, gate)

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // A payload is compared while its valid is high
  always_comb begin
    if (rst_n) begin
      a_job_ready : assert (gold_job_ready == gate_job_ready);
      a_free_jobs : assert (gold_free_jobs == gate_free_jobs);
      a_out_valid : assert (gold_out_valid == gate_out_valid);
      a_evt_valid : assert (gold_evt_valid == gate_evt_valid);
      a_done_valid : assert (gold_done_valid == gate_done_valid);
      a_unexp_valid : assert (gold_unexp_valid == gate_unexp_valid);
      a_unexp_data_valid : assert (gold_unexp_data_valid == gate_unexp_data_valid);
      a_offer_ready : assert (gold_offer_ready == gate_offer_ready);
      a_answer_valid : assert (gold_answer_valid == gate_answer_valid);
      a_stash_offer : assert (gold_stash_offer == gate_stash_offer);
      a_stash_accept : assert (gold_stash_accept == gate_stash_accept);
      a_stash_decline : assert (gold_stash_decline == gate_stash_decline);
      if (gold_out_valid) begin
        a_out_flit : assert (gold_out_flit == gate_out_flit);
      end
      if (gold_done_valid) begin
        a_done : assert (gold_done == gate_done);
      end
      if (gold_unexp_valid) begin
        a_unexp : assert (gold_unexp == gate_unexp);
      end
      if (gold_unexp_data_valid) begin
        a_unexp_data : assert (gold_unexp_data == gate_unexp_data);
      end
      if (gold_answer_valid) begin
        a_answer : assert (gold_answer == gate_answer);
      end
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  // Every reset register is equal in every cycle. The snoop flit, the done
  // record and the offer answer have no reset and are compared above while
  // their valid is high.
  always_comb begin
    if (rst_n) begin
      a_free_count : assert (u_gold.free_jobs == u_gate.free_jobs);
      a_offer_first : assert (u_gold.offer_first == u_gate.offer_first);
      a_out_is_offer : assert (u_gold.out_is_offer == u_gate.out_is_offer);
      a_offer_state : assert (u_gold.u_offer.offer_state == u_gate.u_offer.offer_state);
      a_offer_room : assert (u_gold.u_offer.offer_room == u_gate.u_offer.offer_room);
      a_offer_held : assert (u_gold.u_offer.offer_held == u_gate.u_offer.offer_held);
      a_offer_open : assert (u_gold.u_offer.offer_open == u_gate.u_offer.offer_open);
      a_emit_pointer : assert (u_gold.u_emit_arb.pointer == u_gate.u_emit_arb.pointer);
      a_done_pointer : assert (u_gold.u_done_arb.pointer == u_gate.u_done_arb.pointer);
      for (int slot = 0; slot < NUM_SNP_JOBS; slot++) begin
        assert (u_gold.slot_state[slot] == u_gate.slot_state[slot]);
        assert (u_gold.slot_count[slot] == u_gate.slot_count[slot]);
        assert (u_gold.slot_merge[slot] == u_gate.slot_merge[slot]);
        assert (u_gold.slot_job[slot] == u_gate.slot_job[slot]);
      end
    end
  end

endmodule
