// ============================================================================
// mhn_port_if.sv  Port bundle of one slice for the testbench
// ============================================================================

interface mhn_port_if
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk
);

  logic                         rst_n;

  // Mesh channels
  logic                         req_valid;
  logic                         req_ready;
  req_flit_t                    req_flit;
  logic                         snp_valid;
  logic                         snp_ready;
  snp_flit_t                    snp_flit;
  logic                         rsp_in_valid;
  logic                         rsp_in_ready;
  rsp_flit_t                    rsp_in_flit;
  logic                         rsp_out_valid;
  logic                         rsp_out_ready;
  rsp_flit_t                    rsp_out_flit;
  logic                         dat_in_valid;
  logic                         dat_in_ready;
  dat_flit_t                    dat_in_flit;
  logic                         dat_out_valid;
  logic                         dat_out_ready;
  dat_flit_t                    dat_out_flit;

  // AXI4 write
  logic                         awvalid;
  logic                         awready;
  logic      [    AXI_ID_W-1:0] awid;
  logic      [  AXI_ADDR_W-1:0] awaddr;
  logic      [             7:0] awlen;
  logic      [             2:0] awsize;
  logic      [             1:0] awburst;
  logic                         wvalid;
  logic                         wready;
  logic      [  AXI_DATA_W-1:0] wdata;
  logic      [  AXI_STRB_W-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic      [    AXI_ID_W-1:0] bid;
  logic      [             1:0] bresp;

  // AXI4 read
  logic                         arvalid;
  logic                         arready;
  logic      [    AXI_ID_W-1:0] arid;
  logic      [  AXI_ADDR_W-1:0] araddr;
  logic      [             7:0] arlen;
  logic      [             2:0] arsize;
  logic      [             1:0] arburst;
  logic                         rvalid;
  logic                         rready;
  logic      [    AXI_ID_W-1:0] rid;
  logic      [  AXI_DATA_W-1:0] rdata;
  logic      [             1:0] rresp;
  logic                         rlast;

  // APB4
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic      [  APB_ADDR_W-1:0] paddr;
  logic      [  APB_DATA_W-1:0] pwdata;
  logic      [APB_DATA_W/8-1:0] pstrb;
  logic      [             2:0] pprot;
  logic                         pready;
  logic      [  APB_DATA_W-1:0] prdata;
  logic                         pslverr;

  logic                         irq_err;

endinterface
