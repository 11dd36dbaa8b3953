// ============================================================================
// tb_mhn_gate_traffic.sv : Random traffic through two slice netlists
// ============================================================================

module tb_mhn_gate_traffic;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_env_pkg::*;
  import mhn_tests_pkg::*;

  localparam time ClockHalfPeriod = 1300ps;

  logic clk;

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  mhn_port_if port_if[TB_SLICES] (.clk(clk));

  // ==========================================================================
  // Slices
  // ==========================================================================

  // The netlists start from unknown state. Reset falls before the first
  // clock edge, as in the RTL testbench.
  for (genvar slice = 0; slice < TB_SLICES; slice++) begin : gen_slice
    initial begin
      port_if[slice].rst_n = 1'b1;
      #(ClockHalfPeriod / 4) port_if[slice].rst_n = 1'b0;
    end
  end

  mhn_top u_slice0 (
      .clk            (clk),
      .rst_n          (port_if[0].rst_n),
      .strap_slice_idx(slice_idx_t'(0)),
      .strap_node_id  (node_id_t'(HOME_NODE_BASE)),
      .req_in_valid   (port_if[0].req_valid),
      .req_in_ready   (port_if[0].req_ready),
      .req_in_flit    (port_if[0].req_flit),
      .snp_out_valid  (port_if[0].snp_valid),
      .snp_out_ready  (port_if[0].snp_ready),
      .snp_out_flit   (port_if[0].snp_flit),
      .rsp_in_valid   (port_if[0].rsp_in_valid),
      .rsp_in_ready   (port_if[0].rsp_in_ready),
      .rsp_in_flit    (port_if[0].rsp_in_flit),
      .rsp_out_valid  (port_if[0].rsp_out_valid),
      .rsp_out_ready  (port_if[0].rsp_out_ready),
      .rsp_out_flit   (port_if[0].rsp_out_flit),
      .dat_in_valid   (port_if[0].dat_in_valid),
      .dat_in_ready   (port_if[0].dat_in_ready),
      .dat_in_flit    (port_if[0].dat_in_flit),
      .dat_out_valid  (port_if[0].dat_out_valid),
      .dat_out_ready  (port_if[0].dat_out_ready),
      .dat_out_flit   (port_if[0].dat_out_flit),
      .m_axi_awvalid  (port_if[0].awvalid),
      .m_axi_awready  (port_if[0].awready),
      .m_axi_awid     (port_if[0].awid),
      .m_axi_awaddr   (port_if[0].awaddr),
      .m_axi_awlen    (port_if[0].awlen),
      .m_axi_awsize   (port_if[0].awsize),
      .m_axi_awburst  (port_if[0].awburst),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awqos    (),
      .m_axi_wvalid   (port_if[0].wvalid),
      .m_axi_wready   (port_if[0].wready),
      .m_axi_wdata    (port_if[0].wdata),
      .m_axi_wstrb    (port_if[0].wstrb),
      .m_axi_wlast    (port_if[0].wlast),
      .m_axi_bvalid   (port_if[0].bvalid),
      .m_axi_bready   (port_if[0].bready),
      .m_axi_bid      (port_if[0].bid),
      .m_axi_bresp    (port_if[0].bresp),
      .m_axi_arvalid  (port_if[0].arvalid),
      .m_axi_arready  (port_if[0].arready),
      .m_axi_arid     (port_if[0].arid),
      .m_axi_araddr   (port_if[0].araddr),
      .m_axi_arlen    (port_if[0].arlen),
      .m_axi_arsize   (port_if[0].arsize),
      .m_axi_arburst  (port_if[0].arburst),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arqos    (),
      .m_axi_rvalid   (port_if[0].rvalid),
      .m_axi_rready   (port_if[0].rready),
      .m_axi_rid      (port_if[0].rid),
      .m_axi_rdata    (port_if[0].rdata),
      .m_axi_rresp    (port_if[0].rresp),
      .m_axi_rlast    (port_if[0].rlast),
      .apb_psel       (port_if[0].psel),
      .apb_penable    (port_if[0].penable),
      .apb_pwrite     (port_if[0].pwrite),
      .apb_paddr      (port_if[0].paddr),
      .apb_pwdata     (port_if[0].pwdata),
      .apb_pstrb      (port_if[0].pstrb),
      .apb_pprot      (port_if[0].pprot),
      .apb_pready     (port_if[0].pready),
      .apb_prdata     (port_if[0].prdata),
      .apb_pslverr    (port_if[0].pslverr),
      .irq_err        (port_if[0].irq_err)
  );

  mhn_top u_slice1 (
      .clk            (clk),
      .rst_n          (port_if[1].rst_n),
      .strap_slice_idx(slice_idx_t'(1)),
      .strap_node_id  (node_id_t'(HOME_NODE_BASE + 1)),
      .req_in_valid   (port_if[1].req_valid),
      .req_in_ready   (port_if[1].req_ready),
      .req_in_flit    (port_if[1].req_flit),
      .snp_out_valid  (port_if[1].snp_valid),
      .snp_out_ready  (port_if[1].snp_ready),
      .snp_out_flit   (port_if[1].snp_flit),
      .rsp_in_valid   (port_if[1].rsp_in_valid),
      .rsp_in_ready   (port_if[1].rsp_in_ready),
      .rsp_in_flit    (port_if[1].rsp_in_flit),
      .rsp_out_valid  (port_if[1].rsp_out_valid),
      .rsp_out_ready  (port_if[1].rsp_out_ready),
      .rsp_out_flit   (port_if[1].rsp_out_flit),
      .dat_in_valid   (port_if[1].dat_in_valid),
      .dat_in_ready   (port_if[1].dat_in_ready),
      .dat_in_flit    (port_if[1].dat_in_flit),
      .dat_out_valid  (port_if[1].dat_out_valid),
      .dat_out_ready  (port_if[1].dat_out_ready),
      .dat_out_flit   (port_if[1].dat_out_flit),
      .m_axi_awvalid  (port_if[1].awvalid),
      .m_axi_awready  (port_if[1].awready),
      .m_axi_awid     (port_if[1].awid),
      .m_axi_awaddr   (port_if[1].awaddr),
      .m_axi_awlen    (port_if[1].awlen),
      .m_axi_awsize   (port_if[1].awsize),
      .m_axi_awburst  (port_if[1].awburst),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awqos    (),
      .m_axi_wvalid   (port_if[1].wvalid),
      .m_axi_wready   (port_if[1].wready),
      .m_axi_wdata    (port_if[1].wdata),
      .m_axi_wstrb    (port_if[1].wstrb),
      .m_axi_wlast    (port_if[1].wlast),
      .m_axi_bvalid   (port_if[1].bvalid),
      .m_axi_bready   (port_if[1].bready),
      .m_axi_bid      (port_if[1].bid),
      .m_axi_bresp    (port_if[1].bresp),
      .m_axi_arvalid  (port_if[1].arvalid),
      .m_axi_arready  (port_if[1].arready),
      .m_axi_arid     (port_if[1].arid),
      .m_axi_araddr   (port_if[1].araddr),
      .m_axi_arlen    (port_if[1].arlen),
      .m_axi_arsize   (port_if[1].arsize),
      .m_axi_arburst  (port_if[1].arburst),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arqos    (),
      .m_axi_rvalid   (port_if[1].rvalid),
      .m_axi_rready   (port_if[1].rready),
      .m_axi_rid      (port_if[1].rid),
      .m_axi_rdata    (port_if[1].rdata),
      .m_axi_rresp    (port_if[1].rresp),
      .m_axi_rlast    (port_if[1].rlast),
      .apb_psel       (port_if[1].psel),
      .apb_penable    (port_if[1].penable),
      .apb_pwrite     (port_if[1].pwrite),
      .apb_paddr      (port_if[1].paddr),
      .apb_pwdata     (port_if[1].pwdata),
      .apb_pstrb      (port_if[1].pstrb),
      .apb_pprot      (port_if[1].pprot),
      .apb_pready     (port_if[1].pready),
      .apb_prdata     (port_if[1].prdata),
      .apb_pslverr    (port_if[1].pslverr),
      .irq_err        (port_if[1].irq_err)
  );

  // ==========================================================================
  // Test
  // ==========================================================================

  // The netlist has no directory rows or victim entries by name, so the
  // directory is not compared at the quiet points. Data, responses and the
  // model's checks run as in the RTL testbench.
  initial begin
    mhn_env  env;
    mhn_test test;
    string   name;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=NAME given");
    env  = new(port_if[0], port_if[1]);
    test = mhn_test_create(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    env.cfg.check_directory = 1'b0;
    $display("[0] test %s on the netlist", name);
    env.start();
    test.run();
  end

endmodule
