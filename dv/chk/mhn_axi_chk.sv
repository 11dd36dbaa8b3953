// ============================================================================
// mhn_axi_chk.sv : Assertions bound to mhn_axi
// ============================================================================

module mhn_axi_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int NumIds = NUM_WID,
    parameter int IdW    = $clog2(NUM_WID)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic        [  AXI_ID_W-1:0] m_axi_awid,
    input logic        [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic        [  AXI_ID_W-1:0] m_axi_bid,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic        [  AXI_ID_W-1:0] m_axi_arid,
    input logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                         trk_axi_ar_valid,
    input trk_axi_ar_t                  trk_axi_ar,
    input logic                         axi_trk_ar_ready,
    input logic                         trk_axi_aw_valid,
    input trk_axi_aw_t                  trk_axi_aw,
    input logic                         axi_trk_aw_ready,
    input logic                         axi_trk_b_valid,
    input logic                         axi_dat_wq_valid,
    input logic                         axi_csr_werr_valid,
    input logic        [    NumIds-1:0] id_busy,
    input line_t                        id_line           [NumIds],
    input logic        [    NumIds-1:0] ar_hit
);

  logic [IdW-1:0] b_index;

  assign b_index = m_axi_bid[IdW-1:0];

  // Readies in and after reset
  a_ready_low_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(
      rst_n
  ) |-> !axi_trk_ar_ready && !axi_trk_aw_ready && !m_axi_bready);
  a_bready_high :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) |-> m_axi_bready);

  // AXI address channels hold until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr}
  ));

  // Back-invalidation slots take no BRESP
  a_slot_no_bresp :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_axi_aw_valid && agent_is_binv(
      trk_axi_aw.agent
  ) |-> !trk_axi_aw.want_bresp);

  // The W queue push is the write entry
  a_wq_is_entry :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_dat_wq_valid == (trk_axi_aw_valid && axi_trk_aw_ready));

  // A read never passes an outstanding write of its line
  a_ar_after_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_axi_ar_valid && axi_trk_ar_ready |-> !(|ar_hit));

  // One ID per line, and AW names a busy ID
  for (genvar first = 0; first < NumIds; first++) begin : gen_first
    for (genvar second = first + 1; second < NumIds; second++) begin : gen_second
      a_line_unique :
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
          !(id_busy[first] && id_busy[second] && id_line[first] == id_line[second]));
    end
  end
  a_awid_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(NumIds) && id_busy[m_axi_awid[IdW-1:0]]);

  // A B response for no outstanding write is dropped, so it reaches neither
  // a tracker nor the write-error log
  a_stray_b_dropped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_bvalid && m_axi_bready && !(m_axi_bid < AXI_ID_W'(NumIds) && id_busy[b_index]) |=>
      !axi_trk_b_valid && !axi_csr_werr_valid);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {m_axi_awvalid, m_axi_arvalid, m_axi_bready, axi_trk_b_valid, axi_csr_werr_valid}
  ));
  a_known_ar_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_axi_ar_valid |-> !$isunknown(
      axi_trk_ar_ready
  ));
  a_known_aw_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_axi_aw_valid |-> !$isunknown(
      {axi_trk_aw_ready, axi_dat_wq_valid}
  ));

endmodule

bind mhn_axi mhn_axi_chk u_mhn_axi_chk (.*);
