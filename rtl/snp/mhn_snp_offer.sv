// ============================================================================
// mhn_snp_offer.sv : Stash offer intake, open offers and answers
// ============================================================================

module mhn_snp_offer
  import mhn_pkg::*;
  import mhn_if_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            trk_snp_offer_valid,
    input  trk_snp_offer_t                  trk_snp_offer,
    output logic                            snp_trk_offer_ready,
    output logic                            offer_valid,
    output trk_snp_offer_t                  offer_held,
    input  logic                            offer_load,
    output logic                            offer_send,
    input  logic                            offer_sent,
    input  trk_idx_t                        offer_sent_trk,
    input  logic                            csr_stash_en,
    input  logic            [NUM_CORES-1:0] csr_offline_mask,
    input  logic                            rsp_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Answers are matched on TxnID alone, the source is not checked
    input  rsp_flit_t                       rsp_in_flit,
    // verilator lint_on UNUSEDSIGNAL
    output logic            [  NUM_TRK-1:0] offer_open,
    output logic                            rsp_offer_open,
    output logic                            answer_unexp,
    output logic                            snp_trk_answer_valid,
    output snp_trk_answer_t                 snp_trk_answer,
    output logic                            snp_csr_stash_offer,
    output logic                            snp_csr_stash_accept,
    output logic                            snp_csr_stash_decline
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  typedef enum logic [1:0] {
    OFFER_EMPTY   = 2'h0,
    OFFER_WAIT    = 2'h1,
    OFFER_DROPPED = 2'h2
  } offer_state_e;

  offer_state_e               offer_state;
  offer_state_e               offer_state_next;
  logic                       offer_room;
  logic                       offer_intake;
  logic                       offer_allowed;
  logic                       offer_drop;
  logic                       drop_answer;

  logic                       rsp_is_answer;
  logic                       rsp_is_snoop;
  logic                       rsp_names_trk;
  trk_idx_t                   rsp_trk;
  logic                       rsp_close;
  logic                       rsp_accept;
  logic         [NUM_TRK-1:0] open_set;
  logic         [NUM_TRK-1:0] open_clear;

  // ==========================================================================
  // Intake: one offer held until it is loaded or dropped
  // ==========================================================================

  // Ready is a register, so it is low in reset and in the first cycle after
  assign snp_trk_offer_ready = offer_room;
  assign offer_intake        = trk_snp_offer_valid && offer_room;
  assign offer_valid         = (offer_state == OFFER_WAIT);

  // Enable and offline bit are read in the cycle the offer would be loaded
  assign offer_allowed       = csr_stash_en && !csr_offline_mask[offer_held.tgt];
  assign offer_send          = offer_load && offer_allowed;
  assign offer_drop          = offer_load && !offer_allowed;

  // An answer from RSP in goes first. A dropped offer is answered in the
  // first cycle without one, and stays held meanwhile so that the port takes
  // no new offer.
  assign drop_answer         = (offer_drop || (offer_state == OFFER_DROPPED)) && !rsp_close;

  always_comb begin
    offer_state_next = offer_state;
    unique case (offer_state)
      OFFER_EMPTY: begin
        if (offer_intake) begin
          offer_state_next = OFFER_WAIT;
        end
      end
      OFFER_WAIT: begin
        if (offer_send || (offer_drop && drop_answer)) begin
          offer_state_next = OFFER_EMPTY;
        end else if (offer_drop) begin
          offer_state_next = OFFER_DROPPED;
        end
      end
      OFFER_DROPPED: begin
        if (drop_answer) begin
          offer_state_next = OFFER_EMPTY;
        end
      end
      default: offer_state_next = OFFER_EMPTY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_state <= OFFER_EMPTY;
      offer_room  <= 1'b0;
    end else begin
      offer_state <= offer_state_next;
      offer_room  <= (offer_state_next == OFFER_EMPTY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= '0;
    end else if (offer_intake) begin
      offer_held <= trk_snp_offer;
    end
  end

  // ==========================================================================
  // Answers on RSP in
  // ==========================================================================

  assign rsp_is_answer = rsp_in_valid &&
      ((rsp_in_flit.opcode == RSP_STASH_ACCEPT) || (rsp_in_flit.opcode == RSP_STASH_DECLINE));
  assign rsp_is_snoop = rsp_in_valid &&
      ((rsp_in_flit.opcode == RSP_SNP_RESP) || (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED));
  assign rsp_names_trk = (rsp_in_flit.txn_id < txn_id_t'(NUM_TRK));
  assign rsp_trk = trk_idx_t'(rsp_in_flit.txn_id);
  assign rsp_offer_open = rsp_names_trk && offer_open[rsp_trk];

  // A snoop response or a failed answer to an open offer counts as a decline
  assign rsp_close = rsp_offer_open && (rsp_is_answer || rsp_is_snoop);
  assign rsp_accept = rsp_close && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) &&
      (rsp_in_flit.err == ERR_OK);
  assign answer_unexp = rsp_is_answer && !(rsp_offer_open && (rsp_in_flit.err == ERR_OK));

  // ==========================================================================
  // Open offers
  // ==========================================================================

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      open_set[trk]   = offer_sent && (offer_sent_trk == trk_idx_t'(trk));
      open_clear[trk] = rsp_close && (rsp_trk == trk_idx_t'(trk));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_open <= '0;
    end else begin
      offer_open <= (offer_open & ~open_clear) | open_set;
    end
  end

  // ==========================================================================
  // Answer and counter pulses
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_answer_valid  <= 1'b0;
      snp_csr_stash_offer   <= 1'b0;
      snp_csr_stash_accept  <= 1'b0;
      snp_csr_stash_decline <= 1'b0;
    end else begin
      snp_trk_answer_valid  <= rsp_close || drop_answer;
      snp_csr_stash_offer   <= offer_sent;
      snp_csr_stash_accept  <= rsp_accept;
      snp_csr_stash_decline <= rsp_close && !rsp_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_close) begin
      snp_trk_answer.trk    <= rsp_trk;
      snp_trk_answer.accept <= rsp_accept;
      snp_trk_answer.txn    <= rsp_accept ? txn_id_t'(rsp_in_flit.dbid) : '0;
    end else if (drop_answer) begin
      snp_trk_answer.trk    <= offer_held.trk;
      snp_trk_answer.accept <= 1'b0;
      snp_trk_answer.txn    <= '0;
    end
  end

endmodule
