// ============================================================================
// mhn_csr_chk.sv : Assertions bound to mhn_csr
// ============================================================================

module mhn_csr_chk
  import mhn_pkg::*;
#(
    parameter int NUM_IRQ = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic                  apb_pready,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pslverr,
    input logic                  irq_err,
    input logic                  csr_req_open,
    input logic                  dir_csr_scrub_done,
    input logic [   NUM_IRQ-1:0] irq_status,
    input logic [   NUM_IRQ-1:0] irq_enable
);

  // APB: no wait state and never an error
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) apb_psel && apb_penable |-> apb_pready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);
  a_no_error :
  assert property (@(posedge clk) !apb_pslverr);
  a_read_data_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !apb_psel |-> apb_prdata == '0);

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) irq_err == |(irq_status & irq_enable));

  // REQ opens once and stays open
  a_open_after_scrub :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(
      csr_req_open
  ) |-> $past(
      dir_csr_scrub_done
  ));
  a_open_stays :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) csr_req_open |=> csr_req_open);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {apb_pready, apb_pslverr, irq_err, csr_req_open}
  ));

endmodule

bind mhn_csr mhn_csr_chk u_mhn_csr_chk (.*);
