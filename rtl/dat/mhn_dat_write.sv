// ============================================================================
// mhn_dat_write.sv : AXI W beats in write entry order
// ============================================================================

module mhn_dat_write
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SLOT_W        = DATBUF_W + 1,
    parameter int WRITE_COUNT_W = $clog2(NUM_DATBUF + 1)
) (
    input logic clk,
    input logic rst_n,

    // Memory master
    input logic                axi_dat_wq_valid,
    input logic [DATBUF_W-1:0] axi_dat_wq_line,

    // Line store
    output logic [SLOT_W-1:0] w_slot,
    input  logic [DATA_W-1:0] w_data,
    input  logic [  BE_W-1:0] w_strb,

    // Line use
    output logic                wq_pop,
    output logic [DATBUF_W-1:0] wq_head,

    // AXI4 write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // Queue state for the bound checker
    output logic                     wq_push_ready,
    output logic [WRITE_COUNT_W-1:0] wq_count
);

  logic wq_valid;
  logic w_beat_q;

  // Push ready is read only by the bound checker, which asserts room for every push
  mhn_fifo #(
      .WIDTH(DATBUF_W),
      .DEPTH(NUM_DATBUF)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_dat_wq_valid),
      .push_ready(wq_push_ready),
      .push_data (axi_dat_wq_line),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     (wq_count)
  );

  // Beats come straight from the line, which holds still until its write is out
  assign w_slot       = {wq_head, w_beat_q};
  assign m_axi_wvalid = wq_valid;
  assign m_axi_wdata  = w_data;
  assign m_axi_wstrb  = w_strb;
  assign m_axi_wlast  = w_beat_q;
  assign wq_pop       = wq_valid && m_axi_wready && w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (wq_valid && m_axi_wready) begin
      w_beat_q <= !w_beat_q;
    end
  end

endmodule
