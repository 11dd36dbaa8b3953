// ============================================================================
// mhn_trk_offer.sv : Stash offers to the snoop engine
// ============================================================================

module mhn_trk_offer
  import mhn_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic     [NUM_TRK-1:0] entry_offer_want,
    input  core_id_t               entry_stash_tgt    [NUM_TRK],
    input  line_t                  haz_trk_line       [NUM_TRK],
    output logic     [NUM_TRK-1:0] offer_taken,
    output logic     [NUM_TRK-1:0] answer_here,

    // Snoop engine
    output logic            trk_snp_offer_valid,
    output trk_snp_offer_t  trk_snp_offer,
    input  logic            snp_trk_offer_ready,
    input  logic            snp_trk_answer_valid,
    input  trk_idx_t        snp_trk_answer_trk
);

  // ==========================================================================
  // Pick and output register
  // ==========================================================================

  logic                 pick_valid;
  logic [NUM_TRK-1:0]   pick_grant;
  trk_idx_t             pick_index;
  logic                 load;
  logic                 offer_valid_q;
  trk_snp_offer_t       offer_q;

  // The register is loaded when empty or being emptied, so an offer is held
  // stable until the snoop engine takes it
  assign load = pick_valid && (!offer_valid_q || snp_trk_offer_ready);

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_offer_want),
      .advance    (load),
      .grant_valid(pick_valid),
      .grant      (pick_grant),
      .grant_index(pick_index)
  );

  assign offer_taken = load ? pick_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (load) begin
      offer_valid_q <= 1'b1;
    end else if (snp_trk_offer_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_q.trk  <= pick_index;
      offer_q.tgt  <= entry_stash_tgt[pick_index];
      offer_q.line <= haz_trk_line[pick_index];
    end
  end

  assign trk_snp_offer_valid = offer_valid_q;
  assign trk_snp_offer       = offer_q;

  // ==========================================================================
  // Answers
  // ==========================================================================

  always_comb begin
    answer_here = '0;
    answer_here[snp_trk_answer_trk] = snp_trk_answer_valid;
  end

endmodule
