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
    output logic              w_read_valid,
    output logic [SLOT_W-1:0] w_read_slot,
    input  logic              w_read_grant,
    input  logic [  BE_W-1:0] w_read_be,
    input  logic [DATA_W-1:0] read_data,

    // Line use, released when the last beat leaves
    output logic                wq_release,
    output logic [DATBUF_W-1:0] wq_release_line,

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

  logic                  wq_valid;
  logic                  wq_pop;
  logic [  DATBUF_W-1:0] wq_head;
  logic                  read_beat_q;
  logic                  w_taken;
  logic                  arrive_q;
  logic                  hold_q;
  logic [AXI_STRB_W-1:0] strb_q;
  logic                  last_q;
  logic [  DATBUF_W-1:0] line_q;
  logic [AXI_DATA_W-1:0] hold_data_q;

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

  // ==========================================================================
  // Store reads
  // ==========================================================================

  // A beat is read only when the output register will be free for it. The
  // line leaves the queue once its last beat is read, and stays in use until
  // that beat leaves on W.
  assign w_taken      = m_axi_wvalid && m_axi_wready;
  assign w_read_valid = wq_valid && (!m_axi_wvalid || w_taken);
  assign w_read_slot  = {wq_head, read_beat_q};
  assign wq_pop       = w_read_grant && read_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= 1'b0;
    end else if (w_read_grant) begin
      read_beat_q <= !read_beat_q;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // A beat is shown from the store in the cycle after its read and from the
  // hold register while W stalls, so the store can serve other reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
      hold_q   <= 1'b0;
    end else begin
      arrive_q <= w_read_grant;
      hold_q   <= m_axi_wvalid && !w_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (w_read_grant) begin
      strb_q <= w_read_be;
      last_q <= read_beat_q;
      line_q <= wq_head;
    end
    if (arrive_q && !w_taken) begin
      hold_data_q <= read_data;
    end
  end

  assign m_axi_wvalid    = arrive_q || hold_q;
  assign m_axi_wdata     = hold_q ? hold_data_q : read_data;
  assign m_axi_wstrb     = strb_q;
  assign m_axi_wlast     = last_q;

  assign wq_release      = w_taken && last_q;
  assign wq_release_line = line_q;

endmodule
