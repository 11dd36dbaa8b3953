// ============================================================================
// mhn_cov_top.sv : Port cover points of the slice
// ============================================================================

module mhn_cov_top
  import mhn_pkg::*;
#(
    // Log2 of the cycles after a snoop in which a writeback of its line crosses
    parameter int AGE_W = 7
) (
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

    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [1:0] m_axi_rresp,
    input logic       axi_b_fire,
    input logic       axi_b_to_requester,
    input logic [1:0] m_axi_bresp,
    input logic       irq_err
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic req_fire;
  logic snp_fire;
  logic rsp_in_fire;
  logic rsp_out_fire;
  logic dat_in_fire;
  logic dat_out_fire;
  logic r_fire;

  assign req_fire     = req_in_valid && req_in_ready;
  assign snp_fire     = snp_out_valid && snp_out_ready;
  assign rsp_in_fire  = rsp_in_valid && rsp_in_ready;
  assign rsp_out_fire = rsp_out_valid && rsp_out_ready;
  assign dat_in_fire  = dat_in_valid && dat_in_ready;
  assign dat_out_fire = dat_out_valid && dat_out_ready;
  assign r_fire       = m_axi_rvalid && m_axi_rready;

  // ==========================================================================
  // Outstanding snoop per core
  // ==========================================================================

  // The last snoop sent to each core, open until that core answers it
  logic     [NUM_CORES-1:0] snoop_open;
  logic     [LINE_PA_W-1:0] snoop_line    [NUM_CORES];
  node_id_t                 snoop_fwd_nid [NUM_CORES];
  logic     [NUM_CORES-1:0] snoop_forward;
  logic                     snoop_answer;
  node_id_t                 answer_source;
  logic                     crossing_write_back;
  logic                     crossing_evict;
  logic                     ack_before_forward;
  core_id_t                 req_core;
  logic                     req_from_core;
  logic     [LINE_PA_W-1:0] req_line;

  assign snoop_answer = (rsp_in_fire && ((rsp_in_flit.opcode == RSP_SNP_RESP) ||
      (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED))) || (dat_in_fire &&
      ((dat_in_flit.opcode == DAT_SNP_RESP_DATA) ||
       (dat_in_flit.opcode == DAT_SNP_RESP_DATA_FWDED)));
  assign answer_source = rsp_in_fire ? rsp_in_flit.src_id : dat_in_flit.src_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_open    <= '0;
      snoop_forward <= '0;
    end else begin
      if (snoop_answer && (answer_source < node_id_t'(NUM_CORES))) begin
        snoop_open[answer_source[CORE_W-1:0]] <= 1'b0;
      end
      if (snp_fire && (snp_out_flit.tgt_id < node_id_t'(NUM_CORES))) begin
        snoop_open[snp_out_flit.tgt_id[CORE_W-1:0]] <= 1'b1;
        snoop_forward[snp_out_flit.tgt_id[CORE_W-1:0]] <=
            (snp_out_flit.opcode == SNP_SHARED_FWD) || (snp_out_flit.opcode == SNP_UNIQUE_FWD);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snp_fire && (snp_out_flit.tgt_id < node_id_t'(NUM_CORES))) begin
      snoop_line[snp_out_flit.tgt_id[CORE_W-1:0]]    <= snp_out_flit.addr;
      snoop_fwd_nid[snp_out_flit.tgt_id[CORE_W-1:0]] <= snp_out_flit.fwd_nid;
    end
  end

  assign req_from_core = req_in_flit.src_id < node_id_t'(NUM_CORES);
  assign req_core      = req_in_flit.src_id[CORE_W-1:0];
  assign req_line      = req_in_flit.addr[PA_W-1:LINE_OFS_W];

  // ==========================================================================
  // Outstanding writeback or evict per core
  // ==========================================================================

  // The last WriteBackFull or Evict of each core, open until its completion
  // or RetryAck leaves
  logic     [NUM_CORES-1:0] drop_open;
  logic     [NUM_CORES-1:0] drop_is_write_back;
  logic     [LINE_PA_W-1:0] drop_line          [NUM_CORES];
  txn_id_t                  drop_txn           [NUM_CORES];
  logic                     drop_fire;
  logic                     drop_done;
  core_id_t                 snoop_core;
  core_id_t                 done_core;
  logic                     snoop_to_core;
  logic     [NUM_CORES-1:0] snoop_recent;
  logic     [ AGE_W-1:0]    snoop_age          [NUM_CORES];
  logic                     snoop_before;

  assign drop_fire = req_fire && req_from_core &&
      ((req_in_flit.opcode == REQ_WRITE_BACK_FULL) || (req_in_flit.opcode == REQ_EVICT));
  assign done_core = rsp_out_flit.tgt_id[CORE_W-1:0];
  assign drop_done = rsp_out_fire && (rsp_out_flit.tgt_id < node_id_t'(NUM_CORES)) &&
      drop_open[done_core] && (rsp_out_flit.txn_id == drop_txn[done_core]) &&
      ((rsp_out_flit.opcode == RSP_COMP_DBID) || (rsp_out_flit.opcode == RSP_COMP) ||
       (rsp_out_flit.opcode == RSP_RETRY_ACK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_open <= '0;
    end else begin
      if (drop_done) begin
        drop_open[done_core] <= 1'b0;
      end
      if (drop_fire) begin
        drop_open[req_core] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_fire) begin
      drop_is_write_back[req_core] <= (req_in_flit.opcode == REQ_WRITE_BACK_FULL);
      drop_line[req_core]          <= req_line;
      drop_txn[req_core]           <= req_in_flit.txn_id;
    end
  end

  assign snoop_core    = snp_out_flit.tgt_id[CORE_W-1:0];
  assign snoop_to_core = snp_fire && (snp_out_flit.tgt_id < node_id_t'(NUM_CORES)) &&
      drop_open[snoop_core] && (drop_line[snoop_core] == snp_out_flit.addr);

  // A core that answers a snoop from its pending writeback can do so before
  // the writeback reaches home, so a snoop of the line sent to the core
  // shortly before counts as crossing too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_recent <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (snp_fire && (snp_out_flit.tgt_id == node_id_t'(core))) begin
          snoop_recent[core] <= 1'b1;
          snoop_age[core]    <= '0;
        end else if (snoop_recent[core]) begin
          snoop_age[core]    <= snoop_age[core] + 1'b1;
          snoop_recent[core] <= (snoop_age[core] != '1);
        end
      end
    end
  end

  assign snoop_before = req_fire && req_from_core && (snoop_open[req_core] ||
      snoop_recent[req_core]) && (snoop_line[req_core] == req_line);

  // A writeback or evict and a snoop of its line cross, in either order
  assign crossing_write_back = (snoop_before && (req_in_flit.opcode == REQ_WRITE_BACK_FULL)) ||
      (snoop_to_core && drop_is_write_back[snoop_core]);
  assign crossing_evict = (snoop_before && (req_in_flit.opcode == REQ_EVICT)) ||
      (snoop_to_core && !drop_is_write_back[snoop_core]);

  // The requester's CompAck arrives before the forwarding owner answers
  always_comb begin
    ack_before_forward = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (rsp_in_fire && (rsp_in_flit.opcode == RSP_COMP_ACK) && snoop_open[core] &&
          snoop_forward[core] && (snoop_fwd_nid[core] == rsp_in_flit.src_id)) begin
        ack_before_forward = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Corner cases
  // ==========================================================================

  c_write_back_crosses_snoop :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) crossing_write_back);
  c_evict_crosses_snoop :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) crossing_evict);
  c_ack_before_forward_response :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) ack_before_forward);

  // ==========================================================================
  // Messages
  // ==========================================================================

`define MHN_COV_FLIT(label, fire, flit, op) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) \
      fire && (flit.opcode == op));

  `MHN_COV_FLIT(c_snp_once, snp_fire, snp_out_flit, SNP_ONCE)
  `MHN_COV_FLIT(c_snp_unique, snp_fire, snp_out_flit, SNP_UNIQUE)
  `MHN_COV_FLIT(c_snp_invalidate, snp_fire, snp_out_flit, SNP_INVALIDATE)
  `MHN_COV_FLIT(c_snp_shared_fwd, snp_fire, snp_out_flit, SNP_SHARED_FWD)
  `MHN_COV_FLIT(c_snp_unique_fwd, snp_fire, snp_out_flit, SNP_UNIQUE_FWD)
  `MHN_COV_FLIT(c_rsp_comp, rsp_out_fire, rsp_out_flit, RSP_COMP)
  `MHN_COV_FLIT(c_rsp_comp_dbid, rsp_out_fire, rsp_out_flit, RSP_COMP_DBID)
  `MHN_COV_FLIT(c_rsp_dbid, rsp_out_fire, rsp_out_flit, RSP_DBID)
  `MHN_COV_FLIT(c_rsp_retry_ack, rsp_out_fire, rsp_out_flit, RSP_RETRY_ACK)
  `MHN_COV_FLIT(c_rsp_credit_grant, rsp_out_fire, rsp_out_flit, RSP_CREDIT_GRANT)
  `MHN_COV_FLIT(c_rsp_in_comp_ack, rsp_in_fire, rsp_in_flit, RSP_COMP_ACK)
  `MHN_COV_FLIT(c_rsp_in_snp_resp, rsp_in_fire, rsp_in_flit, RSP_SNP_RESP)
  `MHN_COV_FLIT(c_rsp_in_snp_resp_fwded, rsp_in_fire, rsp_in_flit, RSP_SNP_RESP_FWDED)
  `MHN_COV_FLIT(c_dat_in_snp_resp_data, dat_in_fire, dat_in_flit, DAT_SNP_RESP_DATA)
  `MHN_COV_FLIT(c_dat_in_snp_resp_data_fwded, dat_in_fire, dat_in_flit, DAT_SNP_RESP_DATA_FWDED)
  `MHN_COV_FLIT(c_dat_in_copy_back, dat_in_fire, dat_in_flit, DAT_COPY_BACK_WR_DATA)
  `MHN_COV_FLIT(c_dat_in_non_copy_back, dat_in_fire, dat_in_flit, DAT_NON_COPY_BACK_WR_DATA)
  `MHN_COV_FLIT(c_dat_out_comp_data, dat_out_fire, dat_out_flit, DAT_COMP_DATA)

`undef MHN_COV_FLIT

  // ==========================================================================
  // Memory errors and their responses
  // ==========================================================================

  c_read_slverr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_fire && (m_axi_rresp == AXI_RESP_SLVERR));
  c_read_decerr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_fire && (m_axi_rresp == AXI_RESP_DECERR));
  c_write_slverr_to_requester :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_b_fire && axi_b_to_requester && (m_axi_bresp == AXI_RESP_SLVERR));
  c_write_decerr_to_requester :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_b_fire && axi_b_to_requester && (m_axi_bresp == AXI_RESP_DECERR));
  c_write_slverr_logged :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_b_fire && !axi_b_to_requester && (m_axi_bresp == AXI_RESP_SLVERR));
  c_write_decerr_logged :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_b_fire && !axi_b_to_requester && (m_axi_bresp == AXI_RESP_DECERR));
  c_comp_data_derr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_out_fire && (dat_out_flit.opcode == DAT_COMP_DATA) && (dat_out_flit.err == ERR_DERR));
  c_comp_data_nderr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_out_fire && (dat_out_flit.opcode == DAT_COMP_DATA) && (dat_out_flit.err == ERR_NDERR));
  c_comp_derr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_out_fire && (rsp_out_flit.opcode == RSP_COMP) && (rsp_out_flit.err == ERR_DERR));
  c_comp_nderr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_out_fire && (rsp_out_flit.opcode == RSP_COMP) && (rsp_out_flit.err == ERR_NDERR));
  c_irq_err :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(irq_err));

endmodule

bind mhn_top mhn_cov_top u_mhn_cov_top (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_in_valid      (req_in_valid),
    .req_in_ready      (req_in_ready),
    .req_in_flit       (req_in_flit),
    .snp_out_valid     (snp_out_valid),
    .snp_out_ready     (snp_out_ready),
    .snp_out_flit      (snp_out_flit),
    .rsp_in_valid      (rsp_in_valid),
    .rsp_in_ready      (rsp_in_ready),
    .rsp_in_flit       (rsp_in_flit),
    .rsp_out_valid     (rsp_out_valid),
    .rsp_out_ready     (rsp_out_ready),
    .rsp_out_flit      (rsp_out_flit),
    .dat_in_valid      (dat_in_valid),
    .dat_in_ready      (dat_in_ready),
    .dat_in_flit       (dat_in_flit),
    .dat_out_valid     (dat_out_valid),
    .dat_out_ready     (dat_out_ready),
    .dat_out_flit      (dat_out_flit),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rresp       (m_axi_rresp),
    .axi_b_fire        (u_axi.b_fire),
    .axi_b_to_requester(u_axi.b_info.want_bresp),
    .m_axi_bresp       (m_axi_bresp),
    .irq_err           (irq_err)
);
