// ============================================================================
// tb_mhn_csr.sv : Unit test of the registers
// ============================================================================

module tb_mhn_csr;

  import mhn_pkg::*;

  localparam slice_idx_t SliceIndex = 5'd21;
  localparam node_id_t NodeId = 7'd117;
  localparam int WatchdogLimit = 200;
  localparam int RandomSteps = 3000;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic         [  APB_ADDR_W-1:0] apb_paddr;
  logic         [  APB_DATA_W-1:0] apb_pwdata;
  logic         [APB_DATA_W/8-1:0] apb_pstrb;
  logic         [             2:0] apb_pprot;
  logic                            apb_pready;
  logic         [  APB_DATA_W-1:0] apb_prdata;
  logic                            apb_pslverr;
  logic                            irq_err;
  logic                            csr_req_open;
  logic         [   NUM_CORES-1:0] csr_offline_mask;
  logic                            csr_dir_victim_enable;
  logic                            req_csr_accept;
  logic                            req_csr_retry;
  logic                            req_csr_err_valid;
  req_err_log_t                    req_csr_err;
  logic                            trk_csr_unexp_valid;
  unexp_log_t                      trk_csr_unexp;
  logic                            snp_csr_unexp_valid;
  unexp_log_t                      snp_csr_unexp;
  logic                            dat_csr_unexp_valid;
  unexp_log_t                      dat_csr_unexp;
  logic                            axi_csr_werr_valid;
  pa_t                             axi_csr_werr_addr;
  logic         [             1:0] axi_csr_werr_resp;
  logic                            dir_csr_scrub_done;
  logic                            dir_csr_ecc_valid;
  dir_ecc_log_t                    dir_csr_ecc;
  logic         [         TRK_W:0] trk_csr_active;

  mhn_csr u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .strap_slice_idx      (SliceIndex),
      .strap_node_id        (NodeId),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_pready           (apb_pready),
      .apb_prdata           (apb_prdata),
      .apb_pslverr          (apb_pslverr),
      .irq_err              (irq_err),
      .csr_req_open         (csr_req_open),
      .csr_offline_mask     (csr_offline_mask),
      .csr_dir_victim_enable(csr_dir_victim_enable),
      .req_csr_accept       (req_csr_accept),
      .req_csr_retry        (req_csr_retry),
      .req_csr_err_valid    (req_csr_err_valid),
      .req_csr_err          (req_csr_err),
      .trk_csr_unexp_valid  (trk_csr_unexp_valid),
      .trk_csr_unexp        (trk_csr_unexp),
      .snp_csr_unexp_valid  (snp_csr_unexp_valid),
      .snp_csr_unexp        (snp_csr_unexp),
      .dat_csr_unexp_valid  (dat_csr_unexp_valid),
      .dat_csr_unexp        (dat_csr_unexp),
      .axi_csr_werr_valid   (axi_csr_werr_valid),
      .axi_csr_werr_addr    (axi_csr_werr_addr),
      .axi_csr_werr_resp    (axi_csr_werr_resp),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (dir_csr_ecc_valid),
      .dir_csr_ecc          (dir_csr_ecc),
      .trk_csr_active       (trk_csr_active)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Register model, from the register map
  // ==========================================================================

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_CLR
  } access_e;

  typedef struct {
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_info_t;

  reg_info_t        info            [int];
  logic      [31:0] value           [int];
  int               error_count;
  int               idle_cycles;
  bit               scrubbed;
  bit               purge_busy_seen;
  bit               reqerr_valid;

  function automatic void build_map();
    info[12'h000] = '{"ID", ACC_RO, 32'h4D48_4E01, '1};
    info[12'h004] = '{"STRAPS", ACC_RO, {17'd0, NodeId, 3'd0, SliceIndex}, 32'h0000_7F1F};
    info[12'h008] = '{"CTRL", ACC_RW, 32'h1, 32'h1};
    info[12'h00C] = '{"STATUS", ACC_RO, 32'h0, 32'h3};
    info[12'h010] = '{"IRQ_STATUS", ACC_W1C, 32'h0, 32'h3F};
    info[12'h014] = '{"IRQ_ENABLE", ACC_RW, 32'h0, 32'h3F};
    info[12'h018] = '{"OFFLINE_LO", ACC_RW, 32'h0, '1};
    info[12'h01C] = '{"OFFLINE_HI", ACC_RW, 32'h0, '1};
    info[12'h020] = '{"PURGE_TARGET", ACC_RW, 32'h0, 32'h3F};
    info[12'h030] = '{"REQERR_SEEN", ACC_W1C, 32'h0, 32'h7F};
    info[12'h034] = '{"REQERR_INFO", ACC_RO, 32'h0, 32'h801F_7F07};
    info[12'h038] = '{"REQERR_ADDR_LO", ACC_RO, 32'h0, '1};
    info[12'h03C] = '{"REQERR_ADDR_HI", ACC_RO, 32'h0, 32'hFFFF};
    info[12'h040] = '{"UNEXP_INFO", ACC_RO, 32'h0, 32'hCFFF_7F00};
    info[12'h044] = '{"UNEXP_COUNT", ACC_CLR, 32'h0, '1};
    info[12'h048] = '{"WERR_ADDR_LO", ACC_RO, 32'h0, '1};
    info[12'h04C] = '{"WERR_ADDR_HI", ACC_RO, 32'h0, 32'h8003_FFFF};
    info[12'h050] = '{"ECC_LOG", ACC_RO, 32'h0, 32'h87FF_000F};
    info[12'h060] = '{"CNT_REQ", ACC_CLR, 32'h0, '1};
    info[12'h064] = '{"CNT_RETRY", ACC_CLR, 32'h0, '1};
    info[12'h068] = '{"CNT_BINV_OVF", ACC_CLR, 32'h0, '1};
    info[12'h06C] = '{"CNT_BINV_OTHER", ACC_CLR, 32'h0, '1};
    info[12'h070] = '{"CNT_VIC_HIT", ACC_CLR, 32'h0, '1};
    info[12'h074] = '{"TRK_HWM", ACC_CLR, 32'h0, 32'h7F};
  endfunction

  function automatic void model_reset();
    foreach (info[offset]) value[offset] = info[offset].reset;
    scrubbed     = 1'b0;
    reqerr_valid = 1'b0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  // Effect of an APB write on the model
  function automatic void model_write(int offset, logic [31:0] data, logic [3:0] strb);
    logic [31:0] bits;
    bits = data & strobe_mask(strb);
    if (offset == 12'h008 && strb[0] && data[1]) begin
      if (!scrubbed) value[12'h010][5] = 1'b1;
    end
    if (!info.exists(offset)) return;
    unique case (info[offset].access)
      ACC_RW: begin
        value[offset] = (value[offset] & ~(strobe_mask(strb) & info[offset].mask)) |
            (bits & info[offset].mask);
      end
      ACC_W1C: begin
        value[offset] &= ~(bits & info[offset].mask);
        if (offset == 12'h030 && value[12'h030] == 0) begin
          reqerr_valid = 1'b0;
          value[12'h034][31] = 1'b0;
        end
        if (offset == 12'h010) begin
          value[12'h040][31] = value[12'h010][1];
          value[12'h04C][31] = value[12'h010][2];
          value[12'h050][31] = value[12'h010][3];
        end
      end
      // The high-water mark starts again from the present count
      ACC_CLR: value[offset] = (offset == 12'h074) ? 32'(trk_csr_active) : 0;
      default: ;
    endcase
  endfunction

  function automatic bit model_irq();
    return |(value[12'h010] & value[12'h014] & 32'h3F);
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = strb;
    apb_pprot   = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0) begin
      $error("write %h: pready %b pslverr %b", addr, apb_pready, apb_pslverr);
      error_count++;
    end
    model_write(int'(addr), data, strb);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = addr;
    apb_pstrb   = 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0) begin
      $error("read %h: pready %b pslverr %b", addr, apb_pready, apb_pslverr);
      error_count++;
    end
    data = apb_prdata;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic check_reg(logic [11:0] addr, string what);
    logic [31:0] data;
    logic [31:0] expected;
    apb_read(addr, data);
    expected = info.exists(int'(addr)) ? value[int'(addr)] : 32'h0;
    if (data !== expected) begin
      $error("%s: %s (%h) reads %h, expected %h", what, info.exists(int'(addr)
             ) ? info[int'(addr)].name : "unmapped", addr, data, expected);
      error_count++;
    end
  endtask

  task automatic check_all(string what);
    foreach (info[offset]) check_reg(12'(offset), what);
    if (irq_err !== model_irq()) begin
      $error("%s: irq_err %b, expected %b", what, irq_err, model_irq());
      error_count++;
    end
    if (csr_offline_mask !== {value[12'h01C], value[12'h018]} ||
        csr_dir_victim_enable !== value[12'h008][0] || csr_req_open !== scrubbed) begin
      $error("%s: control outputs differ from the registers", what);
      error_count++;
    end
  endtask

  // ==========================================================================
  // Event drivers with the model's view of each event
  // ==========================================================================

  task automatic pulse_reqerr(req_err_e kind, node_id_t src, logic [4:0] op, pa_t addr);
    @(negedge clk);
    req_csr_err_valid  = 1'b1;
    req_csr_err.kind   = kind;
    req_csr_err.src_id = src;
    req_csr_err.opcode = req_op_e'(op);
    req_csr_err.addr   = addr;
    @(negedge clk);
    req_csr_err_valid = 1'b0;
    value[12'h010][0] = 1'b1;
    if (!reqerr_valid) begin
      value[12'h034] = {1'b1, 10'd0, op, 1'b0, src, 5'd0, 3'(kind)};
      value[12'h038] = addr[31:0];
      value[12'h03C] = {16'd0, addr[47:32]};
      reqerr_valid   = 1'b1;
    end
    value[12'h030][kind] = 1'b1;
  endtask

  function automatic unexp_log_t random_unexp();
    unexp_log_t log;
    log = unexp_log_t'($urandom);
    return log;
  endfunction

  // Any of the three sources, several in one cycle
  task automatic pulse_unexp(logic [2:0] sources);
    unexp_log_t logs   [3];
    unexp_log_t first;
    int         events;
    for (int index = 0; index < 3; index++) logs[index] = random_unexp();
    @(negedge clk);
    trk_csr_unexp_valid = sources[0];
    trk_csr_unexp       = logs[0];
    snp_csr_unexp_valid = sources[1];
    snp_csr_unexp       = logs[1];
    dat_csr_unexp_valid = sources[2];
    dat_csr_unexp       = logs[2];
    @(negedge clk);
    trk_csr_unexp_valid = 1'b0;
    snp_csr_unexp_valid = 1'b0;
    dat_csr_unexp_valid = 1'b0;
    events = $countones(sources);
    if (events == 0) return;
    first = sources[0] ? logs[0] : (sources[1] ? logs[1] : logs[2]);
    if (!value[12'h010][1]) begin
      value[12'h040] = {
        1'b1, first.is_dat, 2'b00, first.opcode, first.txn_id, 1'b0, first.src_id, 8'd0
      };
    end
    value[12'h010][1] = 1'b1;
    value[12'h044] += events;
  endtask

  task automatic pulse_werr(pa_t addr, logic [1:0] resp);
    @(negedge clk);
    axi_csr_werr_valid = 1'b1;
    axi_csr_werr_addr  = addr;
    axi_csr_werr_resp  = resp;
    @(negedge clk);
    axi_csr_werr_valid = 1'b0;
    if (!value[12'h010][2]) begin
      value[12'h048] = addr[31:0];
      value[12'h04C] = {1'b1, 13'd0, resp, addr[47:32]};
    end
    value[12'h010][2] = 1'b1;
  endtask

  task automatic pulse_ecc(logic [10:0] set, logic [3:0] way);
    @(negedge clk);
    dir_csr_ecc_valid = 1'b1;
    dir_csr_ecc.set   = set_idx_t'(set);
    dir_csr_ecc.way   = way;
    @(negedge clk);
    dir_csr_ecc_valid = 1'b0;
    if (!value[12'h010][3]) begin
      value[12'h050] = {1'b1, 4'd0, 11'(set_idx_t'(set)), 12'd0, way};
    end
    value[12'h010][3] = 1'b1;
  endtask

  task automatic pulse_counts(int accepts, int retries);
    for (int index = 0; index < ((accepts > retries) ? accepts : retries); index++) begin
      @(negedge clk);
      req_csr_accept = index < accepts;
      req_csr_retry  = index < retries;
    end
    @(negedge clk);
    req_csr_accept = 1'b0;
    req_csr_retry  = 1'b0;
    value[12'h060] += accepts;
    value[12'h064] += retries;
  endtask

  task automatic set_active(int active);
    @(negedge clk);
    trk_csr_active = (TRK_W + 1)'(active);
    @(negedge clk);
    if (active > value[12'h074]) value[12'h074] = active;
  endtask

  task automatic scrub_done();
    @(negedge clk);
    dir_csr_scrub_done = 1'b1;
    @(negedge clk);
    dir_csr_scrub_done = 1'b0;
    scrubbed = 1'b1;
    value[12'h00C][0] = 1'b1;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    trk_csr_active = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Watchdog on the APB master: an access must complete every few cycles
  always @(posedge clk) begin
    idle_cycles++;
    if (apb_psel && apb_penable && apb_pready) idle_cycles = 0;
    if (idle_cycles > WatchdogLimit)
      $fatal(1, "no APB access completed for %0d cycles", idle_cycles);
    if (!rst_n && apb_pready !== 1'b0) begin
      $error("PREADY high in reset");
      error_count++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic run_access_types();
    logic [31:0] data;
    // Write all ones, then zeros, to every register and a few unmapped offsets
    foreach (info[offset]) begin
      if (offset == 12'h008) continue;
      apb_write(12'(offset), '1);
      check_reg(12'(offset), "after writing ones");
    end
    foreach (info[offset]) begin
      apb_write(12'(offset), '0);
      check_reg(12'(offset), "after writing zeros");
    end
    for (int offset = 12'h024; offset < 12'h030; offset += 4) begin
      apb_write(12'(offset), '1);
      check_reg(12'(offset), "unmapped");
    end
    for (int offset = 12'h054; offset < 12'h060; offset += 4) begin
      apb_write(12'(offset), '1);
      check_reg(12'(offset), "unmapped");
    end
    apb_write(12'h078, '1);
    check_reg(12'h078, "unmapped");
    apb_write(12'hFFC, '1);
    check_reg(12'hFFC, "unmapped");
    // Byte strobes
    apb_write(12'h018, 32'hA5A5_A5A5, 4'b0101);
    check_reg(12'h018, "strobes");
    apb_write(12'h01C, 32'h1234_5678, 4'b1000);
    check_reg(12'h01C, "strobes");
    apb_write(12'h014, 32'h3F, 4'b0000);
    check_reg(12'h014, "no strobe");
    // CTRL: victim enable, and PURGE_START reads 0
    apb_write(12'h008, 32'h0);
    check_reg(12'h008, "CTRL");
    apb_write(12'h008, 32'h1);
    check_reg(12'h008, "CTRL");
    apb_read(12'h008, data);
  endtask

  task automatic run_logs();
    // Field-check errors: first one logged, one sticky bit per kind
    pulse_reqerr(REQERR_ADDRESS, 7'd17, 5'h01, 48'hABCD_0123_4567);
    pulse_reqerr(REQERR_CLASS, 7'd66, 5'h02, 48'h1111_2222_3333);
    pulse_reqerr(REQERR_OFFLINE, 7'd5, 5'h05, 48'h0);
    check_all("field-check log");
    apb_write(12'h030, 32'h8);
    check_all("field-check log, one bit cleared");
    pulse_reqerr(REQERR_CREDIT, 7'd70, 5'h07, 48'h9999_8888_7777);
    apb_write(12'h030, 32'h7F);
    check_all("field-check log cleared");
    pulse_reqerr(REQERR_SOURCE, 7'd99, 5'h03, 48'h4444_5555_6666);
    check_all("field-check log after clear");

    // Unexpected flits from every source, three in one cycle
    pulse_unexp(3'b100);
    pulse_unexp(3'b111);
    pulse_unexp(3'b010);
    check_all("unexpected log");
    apb_write(12'h010, 32'h2);
    pulse_unexp(3'b110);
    check_all("unexpected log after clear");
    apb_write(12'h044, 32'h0);
    check_all("unexpected count cleared");

    // Write errors and ECC
    pulse_werr(48'h0000_DEAD_BEEF, 2'b10);
    pulse_werr(48'h0000_0000_1000, 2'b11);
    pulse_ecc(11'h5A5, 4'hC);
    pulse_ecc(11'h001, 4'h1);
    check_all("write error and ECC log");
    apb_write(12'h010, 32'h0C);
    pulse_ecc(11'h7FF, 4'h3);
    check_all("ECC log after clear");

    // Interrupt
    for (int mask = 0; mask < 64; mask += 7) begin
      apb_write(12'h014, mask);
      check_all("interrupt enable");
    end
    apb_write(12'h010, 32'h3F);
    check_all("every status bit cleared");
  endtask

  task automatic run_event_clear_race();
    unexp_log_t log;
    log = unexp_log_t'(20'h1_2345);
    // An event in the cycle of its W1C clear stays set
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h010;
    apb_pwdata = 32'h2;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable         = 1'b1;
    trk_csr_unexp_valid = 1'b1;
    trk_csr_unexp       = log;
    @(negedge clk);
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    trk_csr_unexp_valid = 1'b0;
    value[12'h010][1]   = 1'b1;
    value[12'h040]      = {1'b1, log.is_dat, 2'b00, log.opcode, log.txn_id, 1'b0, log.src_id, 8'd0};
    value[12'h044] += 1;
    check_all("event meets its clear");
  endtask

  task automatic run_counters();
    pulse_counts(5, 3);
    set_active(12);
    set_active(40);
    set_active(7);
    check_all("counters");
    apb_write(12'h060, 32'h1234);
    apb_write(12'h074, 32'h0);
    set_active(3);
    check_all("counters cleared");
    // Counters wrap at 32 bits
    force u_dut.counter[0] = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.counter[0];
    value[12'h060] = 32'hFFFF_FFFE;
    pulse_counts(3, 0);
    check_all("counter wrap");
  endtask

  task automatic run_purge_and_scrub();
    // PURGE_START before the scrub is refused
    apb_write(12'h008, 32'h3);
    check_all("purge before scrub");
    if (csr_req_open !== 1'b0) begin
      $error("REQ open before the scrub");
      error_count++;
    end
    scrub_done();
    check_all("scrub done");
    apb_write(12'h010, 32'h20);
    // After the scrub the start has no effect yet
    apb_write(12'h008, 32'h3);
    check_all("purge after scrub");
  endtask

  task automatic run_random();
    logic [11:0] offsets[$];
    foreach (info[offset]) offsets.push_back(12'(offset));
    for (int step = 0; step < RandomSteps; step++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 25) begin
        check_reg(offsets[$urandom_range(offsets.size()-1)], "random read");
      end else if (pick < 45) begin
        logic [11:0] addr;
        addr = offsets[$urandom_range(offsets.size()-1)];
        if (addr == 12'h008) apb_write(addr, $urandom & 32'h1, 4'($urandom));
        else apb_write(addr, $urandom, 4'($urandom));
      end else if (pick < 60) begin
        pulse_reqerr(req_err_e'($urandom_range(6)), 7'($urandom), 5'($urandom), {$urandom, $urandom
                     });
      end else if (pick < 72) begin
        pulse_unexp(3'($urandom));
      end else if (pick < 78) begin
        pulse_werr({$urandom, $urandom}, 2'($urandom));
      end else if (pick < 84) begin
        pulse_ecc(11'($urandom), 4'($urandom));
      end else if (pick < 92) begin
        pulse_counts($urandom_range(4), $urandom_range(4));
      end else begin
        set_active($urandom_range(NUM_TRK));
      end
    end
    check_all("end of random run");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    error_count         = 0;
    idle_cycles         = 0;
    rst_n               = 1'b0;
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    apb_pwrite          = 1'b0;
    apb_paddr           = '0;
    apb_pwdata          = '0;
    apb_pstrb           = '0;
    apb_pprot           = '0;
    req_csr_accept      = 1'b0;
    req_csr_retry       = 1'b0;
    req_csr_err_valid   = 1'b0;
    req_csr_err         = '0;
    trk_csr_unexp_valid = 1'b0;
    trk_csr_unexp       = '0;
    snp_csr_unexp_valid = 1'b0;
    snp_csr_unexp       = '0;
    dat_csr_unexp_valid = 1'b0;
    dat_csr_unexp       = '0;
    axi_csr_werr_valid  = 1'b0;
    axi_csr_werr_addr   = '0;
    axi_csr_werr_resp   = '0;
    dir_csr_scrub_done  = 1'b0;
    dir_csr_ecc_valid   = 1'b0;
    dir_csr_ecc         = '0;
    trk_csr_active      = '0;
    build_map();
    do_reset();

    // PURGE_START in the first cycle after reset is refused
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = 12'h008;
    apb_pwdata = 32'h3;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1) begin
      $error("no PREADY on the first access after reset");
      error_count++;
    end
    model_write(12'h008, 32'h3, 4'hF);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    check_all("purge start in the first cycle after reset");

    do_reset();
    check_all("reset values");
    run_access_types();
    do_reset();
    run_logs();
    run_event_clear_race();
    run_counters();
    run_purge_and_scrub();

    // Reset in mid-operation clears everything, scrub state included
    apb_write(12'h018, 32'hFFFF_0000);
    pulse_unexp(3'b001);
    do_reset();
    check_all("reset after traffic");

    scrub_done();
    run_random();

    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
