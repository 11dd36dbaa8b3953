// ============================================================================
// mhn_axi.sv : AXI4 memory master with ordered writes
// ============================================================================

module mhn_axi
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input slice_idx_t strap_slice_idx,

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

    // Trackers
    input  logic        trk_axi_ar_valid,
    input  trk_axi_ar_t trk_axi_ar,
    output logic        axi_trk_ar_ready,
    input  logic        trk_axi_aw_valid,
    input  trk_axi_aw_t trk_axi_aw,
    output logic        axi_trk_aw_ready,
    output logic        axi_trk_b_valid,
    output axi_trk_b_t  axi_trk_b,

    // Data buffer
    output logic                axi_dat_wq_valid,
    output logic [DATBUF_W-1:0] axi_dat_wq_line,

    // Registers
    output logic       axi_csr_werr_valid,
    output pa_t        axi_csr_werr_addr,
    output logic [1:0] axi_csr_werr_resp
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int NumIds = NUM_WID;
  localparam int IdW = $clog2(NUM_WID);
  localparam int WritesPerId = 4;
  localparam int AwDepth = 4;

  // Attributes of every burst: one line as two 32-byte beats
  localparam logic [7:0] AxiLen = 8'd1;
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic AxiLock = 1'b0;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;
  localparam logic [3:0] AxiQos = 4'h0;

  typedef logic [IdW-1:0] wid_t;

  // Per write, kept in its ID queue until the BRESP
  typedef struct packed {
    logic   want_bresp;
    agent_t agent;
  } write_info_t;

  function automatic resp_err_e axi_err(logic [1:0] resp);
    if (resp == AXI_RESP_SLVERR) begin
      return ERR_DERR;
    end
    if (resp == AXI_RESP_DECERR) begin
      return ERR_NDERR;
    end
    return ERR_OK;
  endfunction

  logic run_q;

  // Every ready is held low in reset and in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outstanding-write table
  // ==========================================================================

  // An ID is in use while its queue holds a write; its line is the key
  line_t                    id_line       [NumIds];
  logic        [NumIds-1:0] id_busy;
  logic        [NumIds-1:0] id_push;
  logic        [NumIds-1:0] id_pop;
  logic        [NumIds-1:0] id_push_ready;
  logic        [NumIds-1:0] id_pop_valid;
  write_info_t              id_head       [NumIds];
  write_info_t              aw_info;
  logic                     b_fire;
  wid_t                     b_wid;
  logic        [NumIds-1:0] aw_hit;
  logic        [NumIds-1:0] ar_hit;
  logic                     aw_fire;
  wid_t                     aw_wid;

  assign aw_info.want_bresp = trk_axi_aw.want_bresp;
  assign aw_info.agent      = trk_axi_aw.agent;

  for (genvar id = 0; id < NumIds; id++) begin : gen_id
    // Busy is the queue's valid, so its count is not needed
    /* verilator lint_off PINCONNECTEMPTY */
    mhn_fifo #(
        .WIDTH($bits(write_info_t)),
        .DEPTH(WritesPerId)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(id_push[id]),
        .push_ready(id_push_ready[id]),
        .push_data (aw_info),
        .pop_valid (id_pop_valid[id]),
        .pop_ready (id_pop[id]),
        .pop_data  (id_head[id]),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign id_busy[id] = id_pop_valid[id];
    assign id_push[id] = aw_fire && (aw_wid == wid_t'(id));
    assign id_pop[id]  = b_fire && (b_wid == wid_t'(id));
    assign aw_hit[id]  = id_busy[id] && (id_line[id] == trk_axi_aw.line);
    assign ar_hit[id]  = id_busy[id] && (id_line[id] == trk_axi_ar.line);

    // The key is loaded when a free ID is taken and holds while it is busy
    always_ff @(posedge clk) begin
      if (id_push[id] && !id_busy[id]) begin
        id_line[id] <= trk_axi_aw.line;
      end
    end
  end

  // ==========================================================================
  // Write entry
  // ==========================================================================

  logic aw_hit_any;
  wid_t aw_hit_wid;
  logic free_any;
  wid_t free_wid;
  logic aw_room;
  logic aw_queue_ready;
  logic aw_queue_valid;
  logic aw_queue_pop;
  wid_t aw_queue_head;

  // Same line reuses its ID, so its writes reach memory in order
  always_comb begin
    aw_hit_any = |aw_hit;
    aw_hit_wid = '0;
    for (int id = 0; id < NumIds; id++) begin
      if (aw_hit[id]) begin
        aw_hit_wid = wid_t'(id);
      end
    end
  end

  always_comb begin
    free_any = !(&id_busy);
    free_wid = '0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      if (!id_busy[id]) begin
        free_wid = wid_t'(id);
      end
    end
  end

  assign aw_wid           = aw_hit_any ? aw_hit_wid : free_wid;
  assign aw_room          = aw_hit_any ? id_push_ready[aw_hit_wid] : free_any;
  assign axi_trk_aw_ready = run_q && aw_room && aw_queue_ready;
  assign aw_fire          = trk_axi_aw_valid && axi_trk_aw_ready;

  // The buffer line joins the W queue in entry order
  assign axi_dat_wq_valid = aw_fire;
  assign axi_dat_wq_line  = trk_axi_aw.buf_line;

  /* verilator lint_off PINCONNECTEMPTY */
  mhn_fifo #(
      .WIDTH(IdW),
      .DEPTH(AwDepth)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(aw_queue_ready),
      .push_data (aw_wid),
      .pop_valid (aw_queue_valid),
      .pop_ready (aw_queue_pop),
      .pop_data  (aw_queue_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // AW issue
  // ==========================================================================

  logic aw_valid_q;
  wid_t aw_id_q;
  pa_t  aw_addr_q;
  logic aw_load;

  assign aw_load      = !aw_valid_q || m_axi_awready;
  assign aw_queue_pop = aw_load && aw_queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= aw_queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_queue_pop) begin
      aw_id_q   <= aw_queue_head;
      aw_addr_q <= line_pa(id_line[aw_queue_head], strap_slice_idx);
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = AXI_ID_W'(aw_id_q);
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = AxiLen;
  assign m_axi_awsize  = AxiSize;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awlock  = AxiLock;
  assign m_axi_awcache = AxiCache;
  assign m_axi_awprot  = AxiProt;
  assign m_axi_awqos   = AxiQos;

  // ==========================================================================
  // Write response
  // ==========================================================================

  logic              b_valid_q;
  axi_trk_b_t        b_q;
  logic              werr_valid_q;
  pa_t               werr_addr_q;
  logic        [1:0] werr_resp_q;
  write_info_t       b_info;
  logic              b_error;
  logic              b_known;

  assign m_axi_bready = run_q;
  assign b_wid        = m_axi_bid[IdW-1:0];
  assign b_known      = (m_axi_bid >> IdW) == '0;
  assign b_fire       = m_axi_bvalid && run_q && b_known && id_busy[b_wid];
  assign b_info       = id_head[b_wid];
  assign b_error      = !(m_axi_bresp inside {AXI_RESP_OKAY, AXI_RESP_EXOKAY});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q    <= 1'b0;
      b_q          <= '0;
      werr_valid_q <= 1'b0;
      werr_addr_q  <= '0;
      werr_resp_q  <= '0;
    end else begin
      b_valid_q    <= b_fire && b_info.want_bresp;
      werr_valid_q <= b_fire && !b_info.want_bresp && b_error;
      if (b_fire && b_info.want_bresp) begin
        b_q.agent <= b_info.agent;
        b_q.err   <= axi_err(m_axi_bresp);
      end
      if (b_fire && !b_info.want_bresp && b_error) begin
        werr_addr_q <= line_pa(id_line[b_wid], strap_slice_idx);
        werr_resp_q <= m_axi_bresp;
      end
    end
  end

  assign axi_trk_b_valid    = b_valid_q;
  assign axi_trk_b          = b_q;
  assign axi_csr_werr_valid = werr_valid_q;
  assign axi_csr_werr_addr  = werr_addr_q;
  assign axi_csr_werr_resp  = werr_resp_q;

  // ==========================================================================
  // AR issue
  // ==========================================================================

  logic     ar_valid_q;
  trk_idx_t ar_id_q;
  pa_t      ar_addr_q;
  logic     ar_load;
  logic     ar_blocked;
  logic     ar_fire;

  // A read waits while its line has a write in the table or entering it
  assign ar_blocked = (|ar_hit) || (trk_axi_aw_valid && trk_axi_aw.line == trk_axi_ar.line);
  assign ar_load = !ar_valid_q || m_axi_arready;
  assign axi_trk_ar_ready = run_q && ar_load && !ar_blocked;
  assign ar_fire = trk_axi_ar_valid && axi_trk_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_id_q   <= trk_axi_ar.trk;
      ar_addr_q <= line_pa(trk_axi_ar.line, strap_slice_idx);
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = AxiLen;
  assign m_axi_arsize  = AxiSize;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_arlock  = AxiLock;
  assign m_axi_arcache = AxiCache;
  assign m_axi_arprot  = AxiProt;
  assign m_axi_arqos   = AxiQos;

endmodule
