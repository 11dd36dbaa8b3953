// ============================================================================
// tb_mhn_gate.sv : Reset from unknown state of the slice netlist
// ============================================================================

module tb_mhn_gate;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 512;
  localparam int WatchdogLimit = ResetCycles + CheckCycles + 64;
  localparam int ControlOutputs = 13;

  logic clk;
  logic rst_n;
  int   cycle;
  int   error_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  logic                       req_in_ready;
  logic                       snp_out_valid;
  snp_flit_t                  snp_out_flit;
  logic                       rsp_in_ready;
  logic                       rsp_out_valid;
  rsp_flit_t                  rsp_out_flit;
  logic                       dat_in_ready;
  logic                       dat_out_valid;
  dat_flit_t                  dat_out_flit;
  logic                       m_axi_awvalid;
  logic      [  AXI_ID_W-1:0] m_axi_awid;
  logic      [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic      [           7:0] m_axi_awlen;
  logic      [           2:0] m_axi_awsize;
  logic      [           1:0] m_axi_awburst;
  logic                       m_axi_awlock;
  logic      [           3:0] m_axi_awcache;
  logic      [           2:0] m_axi_awprot;
  logic      [           3:0] m_axi_awqos;
  logic                       m_axi_wvalid;
  logic      [AXI_DATA_W-1:0] m_axi_wdata;
  logic      [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_bready;
  logic                       m_axi_arvalid;
  logic      [  AXI_ID_W-1:0] m_axi_arid;
  logic      [AXI_ADDR_W-1:0] m_axi_araddr;
  logic      [           7:0] m_axi_arlen;
  logic      [           2:0] m_axi_arsize;
  logic      [           1:0] m_axi_arburst;
  logic                       m_axi_arlock;
  logic      [           3:0] m_axi_arcache;
  logic      [           2:0] m_axi_arprot;
  logic      [           3:0] m_axi_arqos;
  logic                       m_axi_rready;
  logic                       apb_pready;
  logic      [APB_DATA_W-1:0] apb_prdata;
  logic                       apb_pslverr;
  logic                       irq_err;

  // --------------------------------------------------------------------------
  // Netlist, with every input idle
  // --------------------------------------------------------------------------

  mhn_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .strap_slice_idx(slice_idx_t'(5'd3)),
      .strap_node_id  (node_id_t'(7'd72)),
      .req_in_valid   (1'b0),
      .req_in_ready   (req_in_ready),
      .req_in_flit    (req_flit_t'('0)),
      .snp_out_valid  (snp_out_valid),
      .snp_out_ready  (1'b1),
      .snp_out_flit   (snp_out_flit),
      .rsp_in_valid   (1'b0),
      .rsp_in_ready   (rsp_in_ready),
      .rsp_in_flit    (rsp_flit_t'('0)),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_ready  (1'b1),
      .rsp_out_flit   (rsp_out_flit),
      .dat_in_valid   (1'b0),
      .dat_in_ready   (dat_in_ready),
      .dat_in_flit    (dat_flit_t'('0)),
      .dat_out_valid  (dat_out_valid),
      .dat_out_ready  (1'b1),
      .dat_out_flit   (dat_out_flit),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (1'b1),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (1'b1),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (1'b1),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      ('0),
      .m_axi_rdata    ('0),
      .m_axi_rresp    ('0),
      .m_axi_rlast    (1'b0),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      ('0),
      .apb_pwdata     ('0),
      .apb_pstrb      ('0),
      .apb_pprot      ('0),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .irq_err        (irq_err)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  logic  [ControlOutputs-1:0] control;
  string                      control_names[ControlOutputs];

  assign control = {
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
  };

  initial begin
    control_names = '{
        "irq_err",
        "apb_pready",
        "m_axi_rready",
        "m_axi_arvalid",
        "m_axi_bready",
        "m_axi_wvalid",
        "m_axi_awvalid",
        "dat_out_valid",
        "dat_in_ready",
        "rsp_out_valid",
        "rsp_in_ready",
        "snp_out_valid",
        "req_in_ready"
    };
  end

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogLimit) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    cycle       = 0;
    error_count = 0;
    rst_n       = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Every control output is sampled in each cycle after the release
    for (int check_cycle = 0; check_cycle < CheckCycles; check_cycle++) begin
      @(negedge clk);
      for (int index = 0; index < ControlOutputs; index++) begin
        if ($isunknown(control[index]) && error_count < 32) begin
          $error("%s is %b in cycle %0d after reset", control_names[index], control[index],
                 check_cycle);
          error_count++;
        end
      end
    end

    if (error_count == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
