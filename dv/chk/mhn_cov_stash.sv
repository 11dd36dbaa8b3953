// ============================================================================
// mhn_cov_stash.sv : Port cover points of home-side stashing
// ============================================================================

module mhn_cov_stash
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      req_in_valid,
    input logic      req_in_ready,
    input req_flit_t req_in_flit,
    input logic      snp_out_valid,
    input logic      snp_out_ready,
    input snp_flit_t snp_out_flit,
    input logic      rsp_in_valid,
    input logic      rsp_in_ready,
    input rsp_flit_t rsp_in_flit,
    input logic      rsp_out_valid,
    input logic      rsp_out_ready,
    input rsp_flit_t rsp_out_flit,
    input logic      dat_in_valid,
    input logic      dat_in_ready,
    input dat_flit_t dat_in_flit,
    input logic      dat_out_valid,
    input logic      dat_out_ready,
    input dat_flit_t dat_out_flit,

    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic                    apb_pready
);

  // ==========================================================================
  // Request kinds
  // ==========================================================================

  localparam int KIND_W = 3;
  localparam int NUM_TXN = 1 << TXN_W;

  typedef enum logic [KIND_W-1:0] {
    KIND_NONE = 3'd0,
    KIND_FULL = 3'd1,
    KIND_PTL = 3'd2,
    KIND_UNIQUE = 3'd3,
    KIND_SHARED = 3'd4
  } kind_e;

  function automatic kind_e kind_of(req_op_e opcode);
    case (opcode)
      REQ_WRITE_UNIQUE_FULL_STASH: return KIND_FULL;
      REQ_WRITE_UNIQUE_PTL_STASH:  return KIND_PTL;
      REQ_STASH_ONCE_UNIQUE:       return KIND_UNIQUE;
      REQ_STASH_ONCE_SHARED:       return KIND_SHARED;
      default:                     return KIND_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic req_fire;
  logic snp_fire;
  logic rsp_in_fire;
  logic rsp_out_fire;
  logic dat_in_fire;
  logic dat_out_fire;
  logic apb_write;

  assign req_fire     = req_in_valid && req_in_ready;
  assign snp_fire     = snp_out_valid && snp_out_ready;
  assign rsp_in_fire  = rsp_in_valid && rsp_in_ready;
  assign rsp_out_fire = rsp_out_valid && rsp_out_ready;
  assign dat_in_fire  = dat_in_valid && dat_in_ready;
  assign dat_out_fire = dat_out_valid && dat_out_ready;
  assign apb_write    = apb_psel && apb_penable && apb_pwrite && apb_pready;

  // ==========================================================================
  // STASH_EN and the offline mask as written through APB
  // ==========================================================================

  logic                 stash_en;
  logic [NUM_CORES-1:0] offline;
  logic                 ctrl_write;
  logic                 stash_en_change;
  logic [NUM_CORES-1:0] offline_next;

  assign ctrl_write      = apb_write && (apb_paddr[11:2] == 10'h002) && apb_pstrb[0];
  assign stash_en_change = ctrl_write && (apb_pwdata[2] != stash_en);

  always_comb begin
    offline_next = offline;
    if (apb_write && (apb_paddr[11:2] == 10'h006)) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (apb_pstrb[lane]) offline_next[lane*8+:8] = apb_pwdata[lane*8+:8];
      end
    end
    if (apb_write && (apb_paddr[11:2] == 10'h007)) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (apb_pstrb[lane]) offline_next[32+lane*8+:8] = apb_pwdata[lane*8+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_en <= 1'b0;
      offline  <= '0;
    end else begin
      if (ctrl_write) stash_en <= apb_pwdata[2];
      offline <= offline_next;
    end
  end

  // ==========================================================================
  // Stash requests, from the request to the Comp of the requester
  // ==========================================================================

  kind_e    req_kind      [  NUM_REQ] [NUM_TXN];
  core_id_t req_target    [  NUM_REQ] [NUM_TXN];
  logic     stash_comp;
  kind_e    comp_kind;
  core_id_t comp_target;
  logic     comp_no_offer;

  // The last stash to each target whose Comp has left and whose offer may follow
  kind_e    expected_kind [NUM_CORES];

  // The tables are not reset. A Comp always follows the handshake of its own
  // request, which wrote the entry, so an entry from before a reset is never
  // used.

  assign stash_comp = rsp_out_fire && (rsp_out_flit.opcode == RSP_COMP) &&
      (rsp_out_flit.err == ERR_OK) && (rsp_out_flit.tgt_id < node_id_t'(NUM_REQ)) &&
      (req_kind[rsp_out_flit.tgt_id][rsp_out_flit.txn_id] != KIND_NONE);
  assign comp_kind = req_kind[rsp_out_flit.tgt_id][rsp_out_flit.txn_id];
  assign comp_target = req_target[rsp_out_flit.tgt_id][rsp_out_flit.txn_id];
  assign comp_no_offer = stash_comp && (!stash_en || offline[comp_target]);

  always_ff @(posedge clk) begin
    if (stash_comp) begin
      req_kind[rsp_out_flit.tgt_id][rsp_out_flit.txn_id] <= KIND_NONE;
      if (!comp_no_offer) expected_kind[comp_target] <= comp_kind;
    end
    if (req_fire && (req_in_flit.src_id < node_id_t'(NUM_REQ))) begin
      req_kind[req_in_flit.src_id][req_in_flit.txn_id] <= kind_of(req_in_flit.opcode);
      req_target[req_in_flit.src_id][req_in_flit.txn_id] <= req_stash_tgt(
          req_in_flit.size, req_in_flit.amo_op
      );
    end
  end

  // ==========================================================================
  // Offers and answers by tracker index
  // ==========================================================================

  logic     [  NUM_TXN-1:0] offer_open;
  kind_e                    offer_kind   [NUM_TXN];
  core_id_t                 offer_target [NUM_TXN];
  logic     [  NUM_TXN-1:0] accept_open;
  logic     [  NUM_TXN-1:0] offer_next;
  logic     [  NUM_TXN-1:0] accept_next;
  txn_id_t                  accept_txn   [NUM_TXN];
  logic     [NUM_CORES-1:0] open_target;
  logic                     offer_fire;
  logic                     answer_fire;
  logic                     answer_open;
  logic                     answer_ok;
  logic                     snoop_answer;
  kind_e                    answer_kind;
  logic                     forward_fire;

  assign offer_fire = snp_fire && (snp_out_flit.opcode == SNP_STASH);
  assign answer_fire = rsp_in_fire &&
      ((rsp_in_flit.opcode == RSP_STASH_ACCEPT) || (rsp_in_flit.opcode == RSP_STASH_DECLINE));
  assign answer_open = offer_open[rsp_in_flit.txn_id];
  assign answer_ok = answer_fire && answer_open && (rsp_in_flit.err == ERR_OK);
  assign answer_kind = offer_kind[rsp_in_flit.txn_id];
  assign snoop_answer = rsp_in_fire && answer_open &&
      ((rsp_in_flit.opcode == RSP_SNP_RESP) || (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED));
  assign forward_fire = snp_fire && accept_open[snp_out_flit.txn_id] &&
      ((snp_out_flit.opcode == SNP_SHARED_FWD) || (snp_out_flit.opcode == SNP_UNIQUE_FWD)) &&
      (snp_out_flit.fwd_nid == node_id_t'(offer_target[snp_out_flit.txn_id])) &&
      (snp_out_flit.fwd_txn_id == accept_txn[snp_out_flit.txn_id]);

  always_comb begin
    open_target = '0;
    for (int txn = 0; txn < NUM_TXN; txn++) begin
      if (offer_open[txn]) open_target[offer_target[txn]] = 1'b1;
    end
  end

  // An accept stays open until the target's CompAck with its TxnID
  always_comb begin
    offer_next  = offer_open;
    accept_next = accept_open;
    for (int txn = 0; txn < NUM_TXN; txn++) begin
      if (rsp_in_fire && (rsp_in_flit.opcode == RSP_COMP_ACK) && accept_open[txn] &&
          (accept_txn[txn] == rsp_in_flit.txn_id) &&
          (node_id_t'(offer_target[txn]) == rsp_in_flit.src_id)) begin
        accept_next[txn] = 1'b0;
      end
    end
    if ((answer_fire && answer_open) || snoop_answer) offer_next[rsp_in_flit.txn_id] = 1'b0;
    if (answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT)) begin
      accept_next[rsp_in_flit.txn_id] = 1'b1;
    end
    if (offer_fire) begin
      offer_next[snp_out_flit.txn_id]  = 1'b1;
      accept_next[snp_out_flit.txn_id] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_open  <= '0;
      accept_open <= '0;
    end else begin
      offer_open  <= offer_next;
      accept_open <= accept_next;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_fire) begin
      offer_kind[snp_out_flit.txn_id]   <= expected_kind[snp_out_flit.tgt_id[CORE_W-1:0]];
      offer_target[snp_out_flit.txn_id] <= snp_out_flit.tgt_id[CORE_W-1:0];
    end
    if (answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT)) begin
      accept_txn[rsp_in_flit.txn_id] <= rsp_in_flit.dbid;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Each request with accept, decline and no offer
  c_full_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) && (answer_kind == KIND_FULL));
  c_full_decline :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_DECLINE) && (answer_kind == KIND_FULL));
  c_full_no_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      comp_no_offer && (comp_kind == KIND_FULL));
  c_ptl_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) && (answer_kind == KIND_PTL));
  c_ptl_decline :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_DECLINE) && (answer_kind == KIND_PTL));
  c_ptl_no_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      comp_no_offer && (comp_kind == KIND_PTL));
  c_once_unique_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) && (answer_kind == KIND_UNIQUE));
  c_once_unique_decline :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_DECLINE) && (answer_kind == KIND_UNIQUE));
  c_once_unique_no_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      comp_no_offer && (comp_kind == KIND_UNIQUE));
  c_once_shared_accept :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) && (answer_kind == KIND_SHARED));
  c_once_shared_decline :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_ok && (rsp_in_flit.opcode == RSP_STASH_DECLINE) && (answer_kind == KIND_SHARED));
  c_once_shared_no_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      comp_no_offer && (comp_kind == KIND_SHARED));

  // Answers that are errors
  c_accept_with_error :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_fire && answer_open && (rsp_in_flit.opcode == RSP_STASH_ACCEPT) &&
      (rsp_in_flit.err != ERR_OK));
  c_decline_with_error :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      answer_fire && answer_open && (rsp_in_flit.opcode == RSP_STASH_DECLINE) &&
      (rsp_in_flit.err != ERR_OK));
  c_snoop_response_to_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) snoop_answer);
  c_answer_without_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) answer_fire && !answer_open);
  c_snoop_data_to_offer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_in_fire && offer_open[dat_in_flit.txn_id] &&
      ((dat_in_flit.opcode == DAT_SNP_RESP_DATA) ||
       (dat_in_flit.opcode == DAT_SNP_RESP_DATA_FWDED)));

  // Crossings
  c_stash_en_change_with_offer_open :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) stash_en_change && |offer_open);
  c_offline_between_offer_and_answer :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      |(offline_next & ~offline & open_target));
  c_comp_data_ud_pass_dirty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_out_fire && (dat_out_flit.opcode == DAT_COMP_DATA) && (dat_out_flit.resp == ST_UD) &&
      dat_out_flit.pass_dirty);
  c_forwarded_stash_once :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) forward_fire);
  c_two_offers_open :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) offer_fire && |offer_open);

endmodule

bind mhn_top mhn_cov_stash u_mhn_cov_stash (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_in_valid (req_in_valid),
    .req_in_ready (req_in_ready),
    .req_in_flit  (req_in_flit),
    .snp_out_valid(snp_out_valid),
    .snp_out_ready(snp_out_ready),
    .snp_out_flit (snp_out_flit),
    .rsp_in_valid (rsp_in_valid),
    .rsp_in_ready (rsp_in_ready),
    .rsp_in_flit  (rsp_in_flit),
    .rsp_out_valid(rsp_out_valid),
    .rsp_out_ready(rsp_out_ready),
    .rsp_out_flit (rsp_out_flit),
    .dat_in_valid (dat_in_valid),
    .dat_in_ready (dat_in_ready),
    .dat_in_flit  (dat_in_flit),
    .dat_out_valid(dat_out_valid),
    .dat_out_ready(dat_out_ready),
    .dat_out_flit (dat_out_flit),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr),
    .apb_pwdata   (apb_pwdata),
    .apb_pstrb    (apb_pstrb),
    .apb_pready   (apb_pready)
);
