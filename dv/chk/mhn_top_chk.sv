// ============================================================================
// mhn_top_chk.sv : Port assertions bound to mhn_top
// ============================================================================

module mhn_top_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int WriteDepth = 16,
    parameter int DatSlots   = NUM_TRK
) (
    input logic                          clk,
    input logic                          rst_n,
    input slice_idx_t                    strap_slice_idx,
    input node_id_t                      strap_node_id,
    input logic                          req_in_valid,
    input logic                          req_in_ready,
    input req_flit_t                     req_in_flit,
    input logic                          snp_out_valid,
    input logic                          snp_out_ready,
    input snp_flit_t                     snp_out_flit,
    input logic                          rsp_in_valid,
    input logic                          rsp_in_ready,
    input rsp_flit_t                     rsp_in_flit,
    input logic                          rsp_out_valid,
    input logic                          rsp_out_ready,
    input rsp_flit_t                     rsp_out_flit,
    input logic                          dat_in_valid,
    input logic                          dat_in_ready,
    input dat_flit_t                     dat_in_flit,
    input logic                          dat_out_valid,
    input logic                          dat_out_ready,
    input dat_flit_t                     dat_out_flit,
    input logic                          m_axi_awvalid,
    input logic                          m_axi_awready,
    input logic       [    AXI_ID_W-1:0] m_axi_awid,
    input logic       [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic       [             7:0] m_axi_awlen,
    input logic       [             2:0] m_axi_awsize,
    input logic       [             1:0] m_axi_awburst,
    input logic                          m_axi_awlock,
    input logic       [             3:0] m_axi_awcache,
    input logic       [             2:0] m_axi_awprot,
    input logic       [             3:0] m_axi_awqos,
    input logic                          m_axi_wvalid,
    input logic                          m_axi_wready,
    input logic       [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic       [  AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                          m_axi_wlast,
    input logic                          m_axi_bvalid,
    input logic                          m_axi_bready,
    input logic       [    AXI_ID_W-1:0] m_axi_bid,
    input logic       [             1:0] m_axi_bresp,
    input logic                          m_axi_arvalid,
    input logic                          m_axi_arready,
    input logic       [    AXI_ID_W-1:0] m_axi_arid,
    input logic       [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic       [             7:0] m_axi_arlen,
    input logic       [             2:0] m_axi_arsize,
    input logic       [             1:0] m_axi_arburst,
    input logic                          m_axi_arlock,
    input logic       [             3:0] m_axi_arcache,
    input logic       [             2:0] m_axi_arprot,
    input logic       [             3:0] m_axi_arqos,
    input logic                          m_axi_rvalid,
    input logic                          m_axi_rready,
    input logic       [    AXI_ID_W-1:0] m_axi_rid,
    input logic       [  AXI_DATA_W-1:0] m_axi_rdata,
    input logic       [             1:0] m_axi_rresp,
    input logic                          m_axi_rlast,
    input logic                          apb_psel,
    input logic                          apb_penable,
    input logic                          apb_pwrite,
    input logic       [  APB_ADDR_W-1:0] apb_paddr,
    input logic       [  APB_DATA_W-1:0] apb_pwdata,
    input logic       [APB_DATA_W/8-1:0] apb_pstrb,
    input logic       [             2:0] apb_pprot,
    input logic                          apb_pready,
    input logic       [  APB_DATA_W-1:0] apb_prdata,
    input logic                          apb_pslverr,
    input logic                          irq_err
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int WidW = $clog2(NUM_WID);
  localparam int CountW = $clog2(WriteDepth + 1);
  localparam int DepthW = $clog2(WriteDepth);
  localparam int SlotW = (DatSlots > 1) ? $clog2(DatSlots) : 1;
  localparam int ScrubW = $clog2(NUM_SETS + 1);
  localparam int IrqBits = 6;
  localparam int SnpTxnLimit = SNP_TXN_BINV_BASE + NUM_BINV;

  localparam logic [7:0] AxiLen = 8'd1;
  localparam logic [2:0] AxiSize = 3'b101;
  localparam logic [1:0] AxiBurst = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;

  localparam logic [APB_ADDR_W-1:0] RegId = 12'h000;
  localparam logic [APB_ADDR_W-1:0] RegStraps = 12'h004;
  localparam logic [APB_ADDR_W-1:0] RegCtrl = 12'h008;
  localparam logic [APB_ADDR_W-1:0] RegStatus = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] RegIrqEnable = 12'h014;
  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4D48_4E11;

  typedef logic [LINE_PA_W-1:0] line_pa_t;

  typedef struct packed {
    logic     valid;
    node_id_t tgt_id;
    txn_id_t  txn_id;
    dat_op_e  opcode;
    dbid_t    dbid;
    cstate_e  resp;
    logic     pass_dirty;
    logic     data_id;
  } dat_half_t;

  // ==========================================================================
  // Reset release and scrub window
  // ==========================================================================

  logic [       1:0] reset_sync;
  logic              reset_known;
  logic              active;
  logic              settled;
  logic [ScrubW-1:0] cycles_out;

  // Logic leaves reset at the second rising edge with rst_n high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= '0;
    end else begin
      reset_sync <= {reset_sync[0], 1'b1};
    end
  end

  assign reset_known = !$isunknown(reset_sync);
  assign active      = (reset_sync[1] === 1'b1);

  // Input readies and the APB port are open from the second cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out <= '0;
    end else if (active && (cycles_out < ScrubW'(NUM_SETS))) begin
      cycles_out <= cycles_out + 1'b1;
    end
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic req_fire;
  logic dat_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic apb_access;
  logic apb_read;
  logic apb_write;

  logic [APB_ADDR_W-1:0] apb_offset;

  assign req_fire   = req_in_valid && req_in_ready;
  assign dat_fire   = dat_out_valid && dat_out_ready;
  assign aw_fire    = m_axi_awvalid && m_axi_awready;
  assign w_fire     = m_axi_wvalid && m_axi_wready;
  assign b_fire     = m_axi_bvalid && m_axi_bready;
  assign ar_fire    = m_axi_arvalid && m_axi_arready;
  assign apb_access = apb_psel && apb_penable;
  assign apb_read   = apb_access && !apb_pwrite;
  assign apb_write  = apb_access && apb_pwrite;
  assign apb_offset = {apb_paddr[APB_ADDR_W-1:2], 2'b00};

  logic request_seen;
  logic ready_seen;
  logic w_second;
  logic ar_waiting;
  logic aw_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen <= 1'b0;
      ready_seen   <= 1'b0;
      w_second     <= 1'b0;
      ar_waiting   <= 1'b0;
      aw_waiting   <= 1'b0;
    end else if (active) begin
      request_seen <= request_seen || req_fire;
      ready_seen   <= ready_seen || req_in_ready;
      w_second     <= w_second ^ w_fire;
      ar_waiting   <= m_axi_arvalid && !m_axi_arready;
      aw_waiting   <= m_axi_awvalid && !m_axi_awready;
    end
  end

  // ==========================================================================
  // Interrupt enable copy
  // ==========================================================================

  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_enable_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable      <= '0;
      irq_enable_last <= '0;
    end else if (active) begin
      irq_enable_last <= irq_enable;
      // Every enable bit sits in byte lane 0, so only that strobe writes them
      if (apb_write && (apb_offset == RegIrqEnable) && apb_pstrb[0]) begin
        irq_enable <= apb_pwdata[IrqBits-1:0];
      end
    end
  end

  function automatic logic offset_mapped(logic [APB_ADDR_W-1:0] offset);
    return (offset <= 12'h020) || ((offset >= 12'h030) && (offset <= 12'h054)) ||
        ((offset >= 12'h060) && (offset <= 12'h074)) || ((offset >= 12'h080) && (offset <= 12'h0A8));
  endfunction

  // ==========================================================================
  // Outstanding writes per AWID
  // ==========================================================================

  line_pa_t              write_line [NUM_WID] [WriteDepth];
  logic     [CountW-1:0] write_count[NUM_WID];

  line_pa_t              aw_line;
  line_pa_t              ar_line;
  logic     [  WidW-1:0] aw_index;
  logic     [  WidW-1:0] b_index;

  assign aw_line  = m_axi_awaddr[AXI_ADDR_W-1:LINE_OFS_W];
  assign ar_line  = m_axi_araddr[AXI_ADDR_W-1:LINE_OFS_W];
  assign aw_index = m_axi_awid[WidW-1:0];
  assign b_index  = m_axi_bid[WidW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_WID; id++) begin
        write_count[id] <= '0;
      end
    end else if (active) begin
      for (int id = 0; id < NUM_WID; id++) begin
        logic pop;
        logic push;
        pop  = b_fire && (m_axi_bid == AXI_ID_W'(id)) && (write_count[id] != '0);
        push = aw_fire && (m_axi_awid == AXI_ID_W'(id)) && (write_count[id] < CountW'(WriteDepth));
        if (pop) begin
          for (int slot = 0; slot < WriteDepth - 1; slot++) begin
            write_line[id][slot] <= write_line[id][slot+1];
          end
        end
        if (push) begin
          write_line[id][DepthW'(write_count[id]-CountW'(pop))] <= aw_line;
        end
        write_count[id] <= write_count[id] + CountW'(push) - CountW'(pop);
      end
    end
  end

  // A write whose BRESP is taken in this cycle no longer blocks a read
  logic ar_write_hit;
  logic aw_other_id_hit;

  always_comb begin
    ar_write_hit    = 1'b0;
    aw_other_id_hit = 1'b0;
    for (int id = 0; id < NUM_WID; id++) begin
      for (int slot = 0; slot < WriteDepth; slot++) begin
        if ((CountW'(slot) < write_count[id]) && (write_line[id][slot] == ar_line) &&
            !(b_fire && (m_axi_bid == AXI_ID_W'(id)) && (slot == 0))) begin
          ar_write_hit = 1'b1;
        end
        if ((CountW'(slot) < write_count[id]) && (write_line[id][slot] == aw_line) &&
            (m_axi_awid != AXI_ID_W'(id))) begin
          aw_other_id_hit = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Open DAT out messages
  // ==========================================================================

  dat_half_t             dat_half            [DatSlots];
  logic                  dat_match_found;
  logic      [SlotW-1:0] dat_match_index;
  logic                  dat_free_found;
  logic      [SlotW-1:0] dat_free_index;
  dat_half_t             dat_match;
  logic                  dat_pair_consistent;

  always_comb begin
    dat_match_found = 1'b0;
    dat_match_index = '0;
    dat_free_found  = 1'b0;
    dat_free_index  = '0;
    for (int slot = 0; slot < DatSlots; slot++) begin
      if (!dat_match_found && dat_half[slot].valid &&
          (dat_half[slot].tgt_id == dat_out_flit.tgt_id) &&
          (dat_half[slot].txn_id == dat_out_flit.txn_id)) begin
        dat_match_found = 1'b1;
        dat_match_index = SlotW'(slot);
      end
      if (!dat_free_found && !dat_half[slot].valid) begin
        dat_free_found = 1'b1;
        dat_free_index = SlotW'(slot);
      end
    end
  end

  assign dat_match = dat_half[dat_match_index];

  assign dat_pair_consistent = (dat_match.opcode == dat_out_flit.opcode) &&
      (dat_match.dbid == dat_out_flit.dbid) && (dat_match.resp == dat_out_flit.resp) &&
      (dat_match.pass_dirty == dat_out_flit.pass_dirty) &&
      (dat_match.data_id != dat_out_flit.data_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < DatSlots; slot++) begin
        dat_half[slot].valid <= 1'b0;
      end
    end else if (active && dat_fire) begin
      if (dat_match_found) begin
        dat_half[dat_match_index].valid <= 1'b0;
      end else if (dat_free_found) begin
        dat_half[dat_free_index] <= '{
            valid: 1'b1,
            tgt_id: dat_out_flit.tgt_id,
            txn_id: dat_out_flit.txn_id,
            opcode: dat_out_flit.opcode,
            dbid: dat_out_flit.dbid,
            resp: dat_out_flit.resp,
            pass_dirty: dat_out_flit.pass_dirty,
            data_id: dat_out_flit.data_id
        };
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic quiet_handshakes;
  logic quiet_outgoing;

  assign quiet_handshakes = !req_in_ready && !snp_out_valid && !rsp_in_ready && !rsp_out_valid &&
      !dat_in_ready && !dat_out_valid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !m_axi_arvalid && !m_axi_rready && !apb_pready;

  assign quiet_outgoing = !snp_out_valid && !rsp_out_valid && !dat_out_valid && !m_axi_awvalid &&
      !m_axi_wvalid && !m_axi_arvalid;

  a_reset_quiet :
  assert property (@(posedge clk) reset_known && !active |-> quiet_handshakes && !irq_err)
  else $error("reset: a valid, ready or irq_err output is high before the first cycle after reset");

  a_reset_slverr :
  assert property (@(posedge clk) reset_known |-> !apb_pslverr)
  else $error("apb: PSLVERR must always be low");

  a_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      {
        req_in_ready,
        snp_out_valid,
        rsp_in_ready,
        rsp_out_valid,
        dat_in_ready,
        dat_out_valid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        apb_pready,
        irq_err
      }
  ))
  else $error("reset: a valid, ready or irq_err output is unknown after reset");

  a_inputs_ready :
  assert property (@(posedge clk) settled |-> rsp_in_ready && dat_in_ready)
  else
    $error("ports: rsp_in_ready and dat_in_ready must be high from the second cycle after reset");

  a_first_cycle_readies :
  assert property (@(posedge clk) active && !settled |->
      !apb_pready && !rsp_in_ready && !dat_in_ready && !m_axi_rready)
  else $error("reset: PREADY, rsp_in_ready, dat_in_ready or RREADY high in the first cycle after reset");

  a_silent_before_request :
  assert property (@(posedge clk) active && !request_seen |-> quiet_outgoing)
  else $error("reset: no snoop, response, data or AXI access before the first REQ handshake");

  // Each directory bank writes one row per cycle at most. The proof build keeps its
  // directory in flip-flops, so this bound is not applied there.
`ifndef MHN_CFG_PROOF
  a_scrub_window :
  assert property (@(posedge clk) active && req_in_ready |-> cycles_out >= ScrubW'(DIR_BANK_ROWS))
  else $error("reset: req_in_ready rose before the scrub could have written every row");
`endif

  // ==========================================================================
  // Outgoing channels hold until taken
  // ==========================================================================

  a_snp_hold :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid && !snp_out_ready |=> snp_out_valid && $stable(
      snp_out_flit
  ))
  else $error("snp out: valid dropped or flit changed before ready");

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && !rsp_out_ready |=> rsp_out_valid && $stable(
      rsp_out_flit
  ))
  else $error("rsp out: valid dropped or flit changed before ready");

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid && !dat_out_ready |=> dat_out_valid && $stable(
      dat_out_flit
  ))
  else $error("dat out: valid dropped or flit changed before ready");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awqos
      }
  ))
  else $error("axi aw: valid dropped or payload changed before ready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("axi w: valid dropped or payload changed before ready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot,
        m_axi_arqos
      }
  ))
  else $error("axi ar: valid dropped or payload changed before ready");

  // ==========================================================================
  // AXI master
  // ==========================================================================

  a_aw_known :
  assert property (@(posedge clk) disable iff (!active) m_axi_awvalid |-> !$isunknown(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("axi aw: unknown payload while valid");

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_awvalid |-> m_axi_awlen == AxiLen && m_axi_awsize == AxiSize &&
      m_axi_awburst == AxiBurst && !m_axi_awlock && m_axi_awcache == AxiCache &&
      m_axi_awprot == '0 && m_axi_awqos == '0)
  else $error("axi aw: burst or attributes differ from the full-line constants");

  a_aw_line_aligned :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_awvalid |-> m_axi_awaddr[LINE_OFS_W-1:0] == '0)
  else $error("axi aw: address is not line aligned");

  a_aw_own_slice :
  assert property (@(posedge clk) disable iff (!active) m_axi_awvalid |-> pa_slice(
      m_axi_awaddr
  ) == strap_slice_idx)
  else $error("axi aw: address does not hash to this slice");

  a_aw_id_range :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(NUM_WID))
  else $error("axi aw: AWID is 16 or above");

  a_aw_same_id_per_line :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_awvalid && !aw_waiting |-> !aw_other_id_hit)
  else $error("axi aw: a write to a line with an unanswered write uses another AWID");

  a_w_known :
  assert property (@(posedge clk) disable iff (!active) m_axi_wvalid |-> !$isunknown(
      {m_axi_wstrb, m_axi_wlast}
  ))
  else $error("axi w: unknown strobes or WLAST while valid");

  a_wlast_second_beat :
  assert property (@(posedge clk) disable iff (!active) m_axi_wvalid |-> m_axi_wlast == w_second)
  else $error("axi w: WLAST must be high on the second beat of each burst and only there");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!active) m_axi_arvalid |-> !$isunknown(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("axi ar: unknown payload while valid");

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_arvalid |-> m_axi_arlen == AxiLen && m_axi_arsize == AxiSize &&
      m_axi_arburst == AxiBurst && !m_axi_arlock && m_axi_arcache == AxiCache &&
      m_axi_arprot == '0 && m_axi_arqos == '0)
  else $error("axi ar: burst or attributes differ from the full-line constants");

  a_ar_line_aligned :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_arvalid |-> m_axi_araddr[LINE_OFS_W-1:0] == '0)
  else $error("axi ar: address is not line aligned");

  a_ar_own_slice :
  assert property (@(posedge clk) disable iff (!active) m_axi_arvalid |-> pa_slice(
      m_axi_araddr
  ) == strap_slice_idx)
  else $error("axi ar: address does not hash to this slice");

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!active) m_axi_arvalid |-> 32'(m_axi_arid) < NUM_TRK)
  else $error("axi ar: ARID is not a tracker index");

  a_ar_after_bresp :
  assert property (@(posedge clk) disable iff (!active)
      m_axi_arvalid && !ar_waiting |-> !ar_write_hit &&
      !(m_axi_awvalid && aw_line == ar_line))
  else $error("axi ar: read issued while a write to its line has no BRESP");

  // RREADY may drop only behind a DAT out flit or a DAT in flit of the two
  // cycles before. Streamed beats wait while DAT out is stalled or carries a
  // buffer send, and buffer beats while DAT in takes the store's write port.
  logic       dat_in_taken;
  logic [1:0] rready_cause;

  assign dat_in_taken = dat_in_valid && dat_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_cause <= '0;
    end else begin
      rready_cause <= {rready_cause[0], dat_out_valid || dat_in_taken};
    end
  end

  a_rready_low_cause :
  assert property (@(posedge clk) settled && !m_axi_rready |-> rready_cause != '0)
  else $error("axi r: RREADY low with no DAT out flit or DAT in flit in the two cycles before");

  // The table is sized for the test traffic, and running out of it is a checker fault
  a_write_table_room :
  assert property (@(posedge clk) disable iff (!active)
      aw_fire |-> write_count[aw_index] < CountW'(WriteDepth))
  else $error("checker: outstanding write table of one AWID is full, raise WriteDepth");

  // ==========================================================================
  // SNP out
  // ==========================================================================

  a_snp_known :
  assert property (@(posedge clk) disable iff (!active) snp_out_valid |-> !$isunknown(
      {
        snp_out_flit.tgt_id,
        snp_out_flit.src_id,
        snp_out_flit.txn_id,
        snp_out_flit.opcode,
        snp_out_flit.addr
      }
  ))
  else $error("snp out: unknown header while valid");

  a_snp_src :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid |-> snp_out_flit.src_id == strap_node_id)
  else $error("snp out: src_id is not strap_node_id");

  a_snp_target_core :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid |-> snp_out_flit.tgt_id < node_id_t'(NUM_CORES))
  else $error("snp out: snoop target is not a core");

  a_snp_opcode :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid |-> snp_out_flit.opcode inside {SNP_ONCE, SNP_UNIQUE, SNP_INVALIDATE,
                                                     SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_STASH})
  else $error("snp out: opcode is not a snoop");

  a_snp_stash_fields :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid && snp_out_flit.opcode == SNP_STASH |->
      snp_out_flit.txn_id < txn_id_t'(NUM_TRK) && snp_out_flit.fwd_nid == '0 &&
      snp_out_flit.fwd_txn_id == '0)
  else $error("snp out: SnpStash without a tracker index, or with forwarding fields set");

  a_snp_txn_range :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid |-> snp_out_flit.txn_id < txn_id_t'(NUM_TRK) ||
      (snp_out_flit.txn_id >= txn_id_t'(SNP_TXN_BINV_BASE) &&
       snp_out_flit.txn_id < txn_id_t'(SnpTxnLimit)))
  else $error("snp out: txn_id is neither a tracker index nor 64 plus a slot");

  a_snp_binv_opcode :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid && snp_out_flit.txn_id >= txn_id_t'(SNP_TXN_BINV_BASE) |->
      snp_out_flit.opcode inside {SNP_UNIQUE, SNP_INVALIDATE})
  else $error("snp out: back-invalidation snoop is not SnpUnique or SnpInvalidate");

  a_snp_own_slice :
  assert property (@(posedge clk) disable iff (!active) snp_out_valid |-> pa_slice(
      {snp_out_flit.addr, {LINE_OFS_W{1'b0}}}
  ) == strap_slice_idx)
  else $error("snp out: line address does not hash to this slice");

  a_snp_forward_target :
  assert property (@(posedge clk) disable iff (!active)
      snp_out_valid && snp_out_flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD} |->
      snp_out_flit.fwd_nid < node_id_t'(NUM_CORES) &&
      snp_out_flit.fwd_nid != snp_out_flit.tgt_id)
  else $error("snp out: forwarding snoop names no other core as fwd_nid");

  // ==========================================================================
  // RSP out
  // ==========================================================================

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!active) rsp_out_valid |-> !$isunknown(rsp_out_flit))
  else $error("rsp out: unknown flit while valid");

  a_rsp_src :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid |-> rsp_out_flit.src_id == strap_node_id)
  else $error("rsp out: src_id is not strap_node_id");

  // The error Comp of a request from a node that is not a requester goes back
  // to that node
  a_rsp_target :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && !(rsp_out_flit.opcode == RSP_COMP && rsp_out_flit.err == ERR_NDERR) |->
      rsp_out_flit.tgt_id < node_id_t'(NUM_REQ))
  else $error("rsp out: target is not a requester");

  a_rsp_opcode :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid |-> rsp_out_flit.opcode inside {RSP_COMP, RSP_COMP_DBID, RSP_DBID,
                                                     RSP_RETRY_ACK, RSP_CREDIT_GRANT})
  else $error("rsp out: opcode is not a home-to-requester response");

  a_rsp_clean :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid |-> !rsp_out_flit.pass_dirty && rsp_out_flit.err != 2'b01)
  else $error("rsp out: pass_dirty set or err uses the unused value 1");

  a_rsp_dbid_range :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid |-> rsp_out_flit.dbid < dbid_t'(NUM_TRK) ||
      (rsp_out_flit.opcode == RSP_COMP && dbid_is_ack(
      rsp_out_flit.dbid
  )))
  else $error("rsp out: dbid is neither a tracker index nor, on a Comp, a CompAck entry");

  a_rsp_comp_state :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode == RSP_COMP |->
      rsp_out_flit.resp inside {ST_I, ST_UC})
  else $error("rsp out: Comp grants a state other than I or UC");

  a_rsp_comp_unique :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode == RSP_COMP && rsp_out_flit.resp == ST_UC |->
      rsp_out_flit.err == ERR_OK && rsp_out_flit.tgt_id < node_id_t'(NUM_CORES))
  else $error("rsp out: Comp UC carries an error or goes to a non-core");

  a_rsp_dbid_messages :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode inside {RSP_COMP_DBID, RSP_DBID} |->
      rsp_out_flit.resp == ST_I && rsp_out_flit.err == ERR_OK)
  else $error("rsp out: CompDBIDResp or DBIDResp with resp not I or err not OK");

  a_rsp_comp_dbid_core :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode == RSP_COMP_DBID |->
      rsp_out_flit.tgt_id < node_id_t'(NUM_CORES))
  else $error("rsp out: CompDBIDResp goes to a non-core");

  a_rsp_retry_fields :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode == RSP_RETRY_ACK |->
      rsp_out_flit.dbid == '0 && rsp_out_flit.resp == ST_I && rsp_out_flit.err == ERR_OK)
  else $error("rsp out: RetryAck fields are not dbid 0, resp I, err OK");

  a_rsp_grant_fields :
  assert property (@(posedge clk) disable iff (!active)
      rsp_out_valid && rsp_out_flit.opcode == RSP_CREDIT_GRANT |->
      rsp_out_flit.txn_id == '0 && rsp_out_flit.dbid == '0 && rsp_out_flit.resp == ST_I &&
      rsp_out_flit.err == ERR_OK)
  else $error("rsp out: CreditGrant fields are not txn_id 0, dbid 0, resp I, err OK");

  // ==========================================================================
  // DAT out
  // ==========================================================================

  a_dat_known :
  assert property (@(posedge clk) disable iff (!active) dat_out_valid |-> !$isunknown(
      {
        dat_out_flit.tgt_id,
        dat_out_flit.src_id,
        dat_out_flit.txn_id,
        dat_out_flit.opcode,
        dat_out_flit.dbid,
        dat_out_flit.resp,
        dat_out_flit.pass_dirty,
        dat_out_flit.err,
        dat_out_flit.data_id,
        dat_out_flit.be
      }
  ))
  else $error("dat out: unknown header or byte enables while valid");

  a_dat_src :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid |-> dat_out_flit.src_id == strap_node_id)
  else $error("dat out: src_id is not strap_node_id");

  a_dat_opcode :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid |-> dat_out_flit.opcode == DAT_COMP_DATA)
  else $error("dat out: opcode is not CompData");

  a_dat_target :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid |-> dat_out_flit.tgt_id < node_id_t'(NUM_REQ))
  else $error("dat out: target is not a requester");

  a_dat_fields :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid |-> (dat_out_flit.dbid < dbid_t'(NUM_TRK) || dbid_is_ack(
      dat_out_flit.dbid
  )) && dat_out_flit.err != 2'b01 && dat_out_flit.resp inside {ST_I, ST_SC, ST_UC, ST_UD})
  else $error("dat out: dbid, err or granted state out of range");

  // Only the CompData UD of an accepted WriteUniqueFullStash passes dirty
  a_dat_pass_dirty :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid |-> dat_out_flit.pass_dirty == (dat_out_flit.resp == ST_UD))
  else $error("dat out: pass_dirty differs from resp UD");

  a_dat_cached_grant :
  assert property (@(posedge clk) disable iff (!active)
      dat_out_valid && dat_out_flit.resp inside {ST_SC, ST_UC, ST_UD} |->
      dat_out_flit.be == '1 && dat_out_flit.tgt_id < node_id_t'(NUM_CORES))
  else $error("dat out: CompData SC, UC or UD without all byte enables or to a non-core");

  a_dat_pair :
  assert property (@(posedge clk) disable iff (!active)
      dat_fire && dat_match_found |-> dat_pair_consistent)
  else $error("dat out: the two flits of a message differ or repeat a data_id");

  a_dat_table_room :
  assert property (@(posedge clk) disable iff (!active)
      dat_fire && !dat_match_found |-> dat_free_found)
  else $error("checker: open DAT out message table is full, raise DatSlots");

  // ==========================================================================
  // APB and interrupt
  // ==========================================================================

  a_apb_pready :
  assert property (@(posedge clk) settled && apb_access |-> apb_pready)
  else $error("apb: PREADY low in an access phase");

  a_apb_wait_ends :
  assert property (@(posedge clk) active && !settled && apb_access |=> apb_access && apb_pready)
  else $error("apb: an access phase of the first cycle after reset did not complete in the second");

  a_apb_read_known :
  assert property (@(posedge clk) active && apb_read |-> !$isunknown(apb_prdata))
  else $error("apb: unknown PRDATA in the access phase of a read");

  a_apb_id :
  assert property (@(posedge clk) active && apb_read && apb_offset == RegId |->
      apb_prdata == IdValue)
  else $error("apb: ID does not read 0x4D484E11");

  a_apb_straps :
  assert property (@(posedge clk) active && apb_read && apb_offset == RegStraps |->
      apb_prdata[4:0] == strap_slice_idx && apb_prdata[14:8] == strap_node_id)
  else $error("apb: STRAPS does not read the strap pins");

  a_apb_purge_start_reads_zero :
  assert property (@(posedge clk) active && apb_read && apb_offset == RegCtrl |-> !apb_prdata[1])
  else $error("apb: CTRL.PURGE_START does not read 0");

  a_apb_unmapped :
  assert property (@(posedge clk) active && apb_read && !offset_mapped(
      apb_offset
  ) |-> apb_prdata == '0)
  else $error("apb: unmapped offset does not read 0");

  // Allows one cycle between the rise of req_in_ready and the STATUS register
  a_scrub_done_before_ready :
  assert property (@(posedge clk) active && apb_read && apb_offset == RegStatus && $past(
      ready_seen
  ) |-> apb_prdata[0])
  else $error("reset: req_in_ready rose while STATUS.SCRUB_DONE was clear");

  // Only a necessary condition, because IRQ_STATUS is not visible at the ports
  a_irq_needs_enable :
  assert property (@(posedge clk) active && irq_err |-> (irq_enable | irq_enable_last) != '0)
  else $error("irq: irq_err high while IRQ_ENABLE is zero");

endmodule

bind mhn_top mhn_top_chk u_mhn_top_chk (.*);
