// ============================================================================
// mhn_top.sv : Malkoha-HN home-node slice
// ============================================================================

module mhn_top
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Straps
    input slice_idx_t strap_slice_idx,
    input node_id_t   strap_node_id,

    // REQ in
    input  logic      req_in_valid,
    output logic      req_in_ready,
    input  req_flit_t req_in_flit,

    // SNP out
    output logic      snp_out_valid,
    input  logic      snp_out_ready,
    output snp_flit_t snp_out_flit,

    // RSP in
    input  logic      rsp_in_valid,
    output logic      rsp_in_ready,
    input  rsp_flit_t rsp_in_flit,

    // RSP out
    output logic      rsp_out_valid,
    input  logic      rsp_out_ready,
    output rsp_flit_t rsp_out_flit,

    // DAT in
    input  logic      dat_in_valid,
    output logic      dat_in_ready,
    input  dat_flit_t dat_in_flit,

    // DAT out
    output logic      dat_out_valid,
    input  logic      dat_out_ready,
    output dat_flit_t dat_out_flit,

    // AXI4 write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,

    // AXI4 write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // AXI4 write response
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    // AXI4 read address
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,

    // AXI4 read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // APB4 registers
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pslverr,

    // Error interrupt
    output logic irq_err
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n_sync;

  mhn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(rst_n_sync)
  );

  // ==========================================================================
  // Unit nets
  // ==========================================================================

  // Intake
  logic            [  NUM_TRK-1:0] trk_req_free;
  req_trk_alloc_t                  req_trk_alloc;
  logic                            req_trk_rsp_valid;
  req_rsp_t                        req_trk_rsp;
  logic                            trk_req_rsp_ready;

  // Directory port
  logic                            trk_dir_req_valid;
  trk_dir_req_t                    trk_dir_req;
  logic                            dir_trk_req_ready;
  logic                            trk_dir_kill;
  logic                            dir_trk_rsp_valid;
  dir_trk_rsp_t                    dir_trk_rsp;
  trk_lock_t                       trk_dir_lock             [  NUM_LOCK];

  // Back-invalidation
  logic                            dir_binv_start_valid;
  dir_binv_start_t                 dir_binv_start;
  logic            [ NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                       binv_dir_pin             [  NUM_BINV];

  // Snoop engine
  logic                            trk_snp_job_valid;
  trk_snp_job_t                    trk_snp_job;
  logic                            snp_trk_job_ready;
  logic            [  SNP_JOB_W:0] snp_trk_free_jobs;
  logic                            snp_trk_done_valid;
  snp_trk_done_t                   snp_trk_done;

  // Stash offers and answers
  logic                            csr_stash_en;
  logic                            trk_snp_offer_valid;
  trk_snp_offer_t                  trk_snp_offer;
  logic                            snp_trk_offer_ready;
  logic                            snp_trk_answer_valid;
  snp_trk_answer_t                 snp_trk_answer;
  logic                            snp_csr_stash_offer;
  logic                            snp_csr_stash_accept;
  logic                            snp_csr_stash_decline;

  // Data buffer
  logic                            trk_dat_alloc_valid;
  agent_t                          trk_dat_alloc_agent;
  buf_kind_t                       trk_dat_alloc_kind;
  logic                            dat_trk_alloc_ready;
  logic            [ DATBUF_W-1:0] dat_trk_alloc_line;
  logic                            trk_dat_send_valid;
  trk_dat_send_t                   trk_dat_send;
  logic                            dat_trk_send_ready;
  logic                            trk_dat_free_valid;
  logic            [ DATBUF_W-1:0] trk_dat_free_line;
  logic                            dat_trk_evt_valid;
  logic                            snp_trk_evt_valid;
  dat_trk_evt_t                    dat_trk_evt;
  node_id_t                        dat_snp_evt_src_id;
  trk_idx_t                        dat_trk_rid;
  trk_dat_rhdr_t                   trk_dat_rhdr;
  logic                            dat_trk_rlast;
  logic                            trk_dat_amo_valid;
  trk_dat_amo_t                    trk_dat_amo;
  logic                            dat_trk_amo_ready;
  logic                            dat_trk_amo_done_valid;
  trk_idx_t                        dat_trk_amo_done_trk;
  dbid_t                           trk_dat_rdbid;
  logic                            dat_trk_rbeat_valid;

  // Memory
  logic                            trk_axi_ar_valid;
  trk_axi_ar_t                     trk_axi_ar;
  logic                            axi_trk_ar_ready;
  logic                            trk_axi_aw_valid;
  trk_axi_aw_t                     trk_axi_aw;
  logic                            axi_trk_aw_ready;
  logic                            axi_trk_b_valid;
  axi_trk_b_t                      axi_trk_b;
  logic                            axi_dat_wq_valid;
  logic            [ DATBUF_W-1:0] axi_dat_wq_line;

  // Registers and events
  logic                            csr_req_open;
  logic            [NUM_CORES-1:0] csr_offline_mask;
  logic                            csr_dir_victim_enable;
  logic                            req_csr_accept;
  logic                            req_csr_retry;
  logic                            req_csr_err_valid;
  req_err_log_t                    req_csr_err;
  logic                            trk_csr_unexp_valid;
  unexp_log_t                      trk_csr_unexp;
  logic                            snp_csr_unexp_valid;
  unexp_log_t                      snp_csr_unexp;
  logic                            snp_csr_unexp_data_valid;
  unexp_log_t                      snp_csr_unexp_data;
  logic                            dat_csr_unexp_valid;
  unexp_log_t                      dat_csr_unexp;
  logic                            axi_csr_werr_valid;
  pa_t                             axi_csr_werr_addr;
  logic            [          1:0] axi_csr_werr_resp;
  logic                            dir_csr_scrub_done;
  logic                            dir_csr_ecc_valid;
  dir_ecc_log_t                    dir_csr_ecc;
  logic                            dir_csr_vic_hit;
  logic                            dir_csr_binv_ovf;
  logic                            dir_csr_binv_other;
  logic            [      TRK_W:0] trk_csr_active;

  // Purge, retire table and lost entries
  logic                            csr_dir_purge_valid;
  set_idx_t                        csr_dir_purge_set;
  core_id_t                        csr_dir_purge_core;
  logic                            dir_csr_purge_ready;
  logic                            dir_csr_purge_done;
  retire_mask_t                    dir_csr_retire_valid;
  dir_ecc_log_t                    dir_csr_retire           [NUM_RETIRE];
  logic                            dir_csr_retire_ovf;
  retire_mask_t                    csr_dir_retire_free;
  logic                            dir_trk_lost_valid;
  dir_ecc_log_t                    dir_trk_lost;

  logic                            rsp_in_fire;

  assign rsp_in_fire = rsp_in_valid & rsp_in_ready;

  // ==========================================================================
  // Intake
  // ==========================================================================

  // The address check takes a registered copy of the slice index, so that no
  // path runs from the strap pin to req_in_ready. The strap is static out of
  // reset and REQ opens only after the scrub, so the copy is always current.
  slice_idx_t strap_slice_idx_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      strap_slice_idx_q <= '0;
    end else begin
      strap_slice_idx_q <= strap_slice_idx;
    end
  end

  mhn_req_in u_req_in (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .strap_slice_idx  (strap_slice_idx_q),
      .strap_node_id    (strap_node_id),
      .req_in_valid     (req_in_valid),
      .req_in_ready     (req_in_ready),
      .req_in_flit      (req_in_flit),
      .csr_req_open     (csr_req_open),
      .csr_offline_mask (csr_offline_mask),
      .trk_req_free     (trk_req_free),
      .req_trk_alloc    (req_trk_alloc),
      .req_trk_rsp_valid(req_trk_rsp_valid),
      .req_trk_rsp      (req_trk_rsp),
      .trk_req_rsp_ready(trk_req_rsp_ready),
      .req_csr_accept   (req_csr_accept),
      .req_csr_retry    (req_csr_retry),
      .req_csr_err_valid(req_csr_err_valid),
      .req_csr_err      (req_csr_err)
  );

  // ==========================================================================
  // Trackers
  // ==========================================================================

  mhn_trk u_trk (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .strap_node_id         (strap_node_id),
      .req_trk_alloc         (req_trk_alloc),
      .trk_req_free          (trk_req_free),
      .req_trk_rsp_valid     (req_trk_rsp_valid),
      .req_trk_rsp           (req_trk_rsp),
      .trk_req_rsp_ready     (trk_req_rsp_ready),
      .rsp_out_valid         (rsp_out_valid),
      .rsp_out_ready         (rsp_out_ready),
      .rsp_out_flit          (rsp_out_flit),
      .rsp_in_valid          (rsp_in_valid),
      .rsp_in_ready          (rsp_in_ready),
      .rsp_in_flit           (rsp_in_flit),
      .trk_dir_req_valid     (trk_dir_req_valid),
      .trk_dir_req           (trk_dir_req),
      .dir_trk_req_ready     (dir_trk_req_ready),
      .trk_dir_kill          (trk_dir_kill),
      .dir_trk_rsp_valid     (dir_trk_rsp_valid),
      .dir_trk_rsp           (dir_trk_rsp),
      .trk_dir_lock          (trk_dir_lock),
      .dir_trk_lost_valid    (dir_trk_lost_valid),
      .dir_trk_lost          (dir_trk_lost),
      .dir_trk_purge_valid   (csr_dir_purge_valid && dir_csr_purge_ready),
      .dir_trk_purge_set     (csr_dir_purge_set),
      .dir_trk_purge_core    (csr_dir_purge_core),
      .dir_binv_start_valid  (dir_binv_start_valid),
      .dir_binv_start        (dir_binv_start),
      .binv_dir_busy         (binv_dir_busy),
      .binv_dir_pin          (binv_dir_pin),
      .trk_snp_job_valid     (trk_snp_job_valid),
      .trk_snp_job           (trk_snp_job),
      .snp_trk_job_ready     (snp_trk_job_ready),
      .snp_trk_free_jobs     (snp_trk_free_jobs),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .csr_stash_en          (csr_stash_en),
      .csr_offline_mask      (csr_offline_mask),
      .trk_snp_offer_valid   (trk_snp_offer_valid),
      .trk_snp_offer         (trk_snp_offer),
      .snp_trk_offer_ready   (snp_trk_offer_ready),
      .snp_trk_answer_valid  (snp_trk_answer_valid),
      .snp_trk_answer        (snp_trk_answer),
      .trk_dat_alloc_valid   (trk_dat_alloc_valid),
      .trk_dat_alloc_agent   (trk_dat_alloc_agent),
      .trk_dat_alloc_kind    (trk_dat_alloc_kind),
      .dat_trk_alloc_ready   (dat_trk_alloc_ready),
      .dat_trk_alloc_line    (dat_trk_alloc_line),
      .trk_dat_send_valid    (trk_dat_send_valid),
      .trk_dat_send          (trk_dat_send),
      .dat_trk_send_ready    (dat_trk_send_ready),
      .trk_dat_free_valid    (trk_dat_free_valid),
      .trk_dat_free_line     (trk_dat_free_line),
      .dat_trk_evt_valid     (snp_trk_evt_valid),
      .dat_trk_evt           (dat_trk_evt),
      .dat_trk_rid           (dat_trk_rid),
      .dat_trk_rlast         (dat_trk_rlast),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .trk_dat_rdbid         (trk_dat_rdbid),
      .dat_trk_rbeat_valid   (dat_trk_rbeat_valid),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_ready     (dat_trk_amo_ready),
      .dat_trk_amo_done_valid(dat_trk_amo_done_valid),
      .dat_trk_amo_done_trk  (dat_trk_amo_done_trk),
      .trk_axi_ar_valid      (trk_axi_ar_valid),
      .trk_axi_ar            (trk_axi_ar),
      .axi_trk_ar_ready      (axi_trk_ar_ready),
      .trk_axi_aw_valid      (trk_axi_aw_valid),
      .trk_axi_aw            (trk_axi_aw),
      .axi_trk_aw_ready      (axi_trk_aw_ready),
      .axi_trk_b_valid       (axi_trk_b_valid),
      .axi_trk_b             (axi_trk_b),
      .trk_csr_unexp_valid   (trk_csr_unexp_valid),
      .trk_csr_unexp         (trk_csr_unexp),
      .trk_csr_active        (trk_csr_active)
  );

  // ==========================================================================
  // Directory
  // ==========================================================================

  mhn_dir u_dir (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp          (dir_trk_rsp),
      .trk_dir_lock         (trk_dir_lock),
      .dir_binv_start_valid (dir_binv_start_valid),
      .dir_binv_start       (dir_binv_start),
      .binv_dir_busy        (binv_dir_busy),
      .binv_dir_pin         (binv_dir_pin),
      .csr_dir_victim_enable(csr_dir_victim_enable),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (dir_csr_ecc_valid),
      .dir_csr_ecc          (dir_csr_ecc),
      .dir_csr_vic_hit      (dir_csr_vic_hit),
      .dir_csr_binv_ovf     (dir_csr_binv_ovf),
      .dir_csr_binv_other   (dir_csr_binv_other),
      .dir_trk_lost_valid   (dir_trk_lost_valid),
      .dir_trk_lost         (dir_trk_lost),
      .csr_dir_purge_valid  (csr_dir_purge_valid),
      .csr_dir_purge_set    (csr_dir_purge_set),
      .csr_dir_purge_core   (csr_dir_purge_core),
      .dir_csr_purge_ready  (dir_csr_purge_ready),
      .dir_csr_purge_done   (dir_csr_purge_done),
      .dir_csr_retire_valid (dir_csr_retire_valid),
      .dir_csr_retire       (dir_csr_retire),
      .dir_csr_retire_ovf   (dir_csr_retire_ovf),
      .csr_dir_retire_free  (csr_dir_retire_free)
  );

  // ==========================================================================
  // Snoop engine
  // ==========================================================================

  mhn_snp u_snp (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .strap_slice_idx         (strap_slice_idx),
      .strap_node_id           (strap_node_id),
      .trk_snp_job_valid       (trk_snp_job_valid),
      .trk_snp_job             (trk_snp_job),
      .snp_trk_job_ready       (snp_trk_job_ready),
      .snp_trk_free_jobs       (snp_trk_free_jobs),
      .snp_out_valid           (snp_out_valid),
      .snp_out_ready           (snp_out_ready),
      .snp_out_flit            (snp_out_flit),
      .rsp_in_valid            (rsp_in_fire),
      .rsp_in_flit             (rsp_in_flit),
      .dat_trk_evt_valid       (dat_trk_evt_valid),
      .dat_trk_evt             (dat_trk_evt),
      .dat_snp_evt_src_id      (dat_snp_evt_src_id),
      .snp_trk_evt_valid       (snp_trk_evt_valid),
      .snp_trk_done_valid      (snp_trk_done_valid),
      .snp_trk_done            (snp_trk_done),
      .trk_snp_offer_valid     (trk_snp_offer_valid),
      .trk_snp_offer           (trk_snp_offer),
      .snp_trk_offer_ready     (snp_trk_offer_ready),
      .snp_trk_answer_valid    (snp_trk_answer_valid),
      .snp_trk_answer          (snp_trk_answer),
      .csr_offline_mask        (csr_offline_mask),
      .csr_stash_en            (csr_stash_en),
      .snp_csr_stash_offer     (snp_csr_stash_offer),
      .snp_csr_stash_accept    (snp_csr_stash_accept),
      .snp_csr_stash_decline   (snp_csr_stash_decline),
      .snp_csr_unexp_valid     (snp_csr_unexp_valid),
      .snp_csr_unexp           (snp_csr_unexp),
      .snp_csr_unexp_data_valid(snp_csr_unexp_data_valid),
      .snp_csr_unexp_data      (snp_csr_unexp_data)
  );

  // ==========================================================================
  // Data buffer
  // ==========================================================================

  mhn_dat u_dat (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .strap_node_id         (strap_node_id),
      .dat_in_valid          (dat_in_valid),
      .dat_in_ready          (dat_in_ready),
      .dat_in_flit           (dat_in_flit),
      .dat_out_valid         (dat_out_valid),
      .dat_out_ready         (dat_out_ready),
      .dat_out_flit          (dat_out_flit),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .trk_dat_alloc_valid   (trk_dat_alloc_valid),
      .trk_dat_alloc_agent   (trk_dat_alloc_agent),
      .trk_dat_alloc_kind    (trk_dat_alloc_kind),
      .dat_trk_alloc_ready   (dat_trk_alloc_ready),
      .dat_trk_alloc_line    (dat_trk_alloc_line),
      .trk_dat_send_valid    (trk_dat_send_valid),
      .trk_dat_send          (trk_dat_send),
      .dat_trk_send_ready    (dat_trk_send_ready),
      .trk_dat_free_valid    (trk_dat_free_valid),
      .trk_dat_free_line     (trk_dat_free_line),
      .dat_trk_evt_valid     (dat_trk_evt_valid),
      .dat_trk_evt           (dat_trk_evt),
      .dat_snp_evt_src_id    (dat_snp_evt_src_id),
      .dat_trk_rid           (dat_trk_rid),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .dat_trk_rlast         (dat_trk_rlast),
      .trk_dat_rdbid         (trk_dat_rdbid),
      .dat_trk_rbeat_valid   (dat_trk_rbeat_valid),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_ready     (dat_trk_amo_ready),
      .dat_trk_amo_done_valid(dat_trk_amo_done_valid),
      .dat_trk_amo_done_trk  (dat_trk_amo_done_trk),
      .axi_dat_wq_valid      (axi_dat_wq_valid),
      .axi_dat_wq_line       (axi_dat_wq_line),
      .dat_csr_unexp_valid   (dat_csr_unexp_valid),
      .dat_csr_unexp         (dat_csr_unexp)
  );

  // ==========================================================================
  // Memory master
  // ==========================================================================

  mhn_axi u_axi (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .strap_slice_idx   (strap_slice_idx),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .trk_axi_ar_valid  (trk_axi_ar_valid),
      .trk_axi_ar        (trk_axi_ar),
      .axi_trk_ar_ready  (axi_trk_ar_ready),
      .trk_axi_aw_valid  (trk_axi_aw_valid),
      .trk_axi_aw        (trk_axi_aw),
      .axi_trk_aw_ready  (axi_trk_aw_ready),
      .axi_trk_b_valid   (axi_trk_b_valid),
      .axi_trk_b         (axi_trk_b),
      .axi_dat_wq_valid  (axi_dat_wq_valid),
      .axi_dat_wq_line   (axi_dat_wq_line),
      .axi_csr_werr_valid(axi_csr_werr_valid),
      .axi_csr_werr_addr (axi_csr_werr_addr),
      .axi_csr_werr_resp (axi_csr_werr_resp)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  mhn_csr u_csr (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .strap_slice_idx         (strap_slice_idx),
      .strap_node_id           (strap_node_id),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq_err                 (irq_err),
      .csr_req_open            (csr_req_open),
      .csr_offline_mask        (csr_offline_mask),
      .csr_dir_victim_enable   (csr_dir_victim_enable),
      .csr_stash_en            (csr_stash_en),
      .req_csr_accept          (req_csr_accept),
      .req_csr_retry           (req_csr_retry),
      .req_csr_err_valid       (req_csr_err_valid),
      .req_csr_err             (req_csr_err),
      .trk_csr_unexp_valid     (trk_csr_unexp_valid),
      .trk_csr_unexp           (trk_csr_unexp),
      .snp_csr_unexp_valid     (snp_csr_unexp_valid),
      .snp_csr_unexp           (snp_csr_unexp),
      .snp_csr_unexp_data_valid(snp_csr_unexp_data_valid),
      .snp_csr_unexp_data      (snp_csr_unexp_data),
      .dat_csr_unexp_valid     (dat_csr_unexp_valid),
      .dat_csr_unexp           (dat_csr_unexp),
      .axi_csr_werr_valid      (axi_csr_werr_valid),
      .axi_csr_werr_addr       (axi_csr_werr_addr),
      .axi_csr_werr_resp       (axi_csr_werr_resp),
      .dir_csr_scrub_done      (dir_csr_scrub_done),
      .dir_csr_ecc_valid       (dir_csr_ecc_valid),
      .dir_csr_ecc             (dir_csr_ecc),
      .dir_csr_vic_hit         (dir_csr_vic_hit),
      .dir_csr_binv_ovf        (dir_csr_binv_ovf),
      .dir_csr_binv_other      (dir_csr_binv_other),
      .trk_csr_active          (trk_csr_active),
      .snp_csr_stash_offer     (snp_csr_stash_offer),
      .snp_csr_stash_accept    (snp_csr_stash_accept),
      .snp_csr_stash_decline   (snp_csr_stash_decline),
      .csr_dir_purge_valid     (csr_dir_purge_valid),
      .csr_dir_purge_set       (csr_dir_purge_set),
      .csr_dir_purge_core      (csr_dir_purge_core),
      .dir_csr_purge_ready     (dir_csr_purge_ready),
      .dir_csr_purge_done      (dir_csr_purge_done),
      .dir_csr_retire_valid    (dir_csr_retire_valid),
      .dir_csr_retire          (dir_csr_retire),
      .dir_csr_retire_ovf      (dir_csr_retire_ovf),
      .csr_dir_retire_free     (csr_dir_retire_free)
  );

endmodule
