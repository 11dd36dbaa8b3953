// ============================================================================
// tb_mhn_csr.sv : Unit test of the registers
// ============================================================================

module tb_mhn_csr;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam slice_idx_t SliceIndex = 5'd21;
  localparam node_id_t NodeId = 7'd117;
  localparam int WatchdogLimit = 200;
  localparam int RandomSteps = 3000;
  localparam int PurgeDelay = 4;
  localparam int PurgeCycleLimit = 16 * NUM_SETS + 1000;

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
  logic                            csr_stash_en;
  logic                            req_csr_accept;
  logic                            req_csr_retry;
  logic                            req_csr_err_valid;
  req_err_log_t                    req_csr_err;
  logic                            trk_csr_unexp_valid;
  unexp_log_t                      trk_csr_unexp;
  logic                            snp_csr_unexp_valid;
  unexp_log_t                      snp_csr_unexp;
  logic                            snp_csr_unexp_data_valid;
  unexp_log_t                      snp_csr_unexp_data;
  logic                            dat_csr_unexp_valid;
  unexp_log_t                      dat_csr_unexp;
  logic                            axi_csr_werr_valid;
  pa_t                             axi_csr_werr_addr;
  logic         [             1:0] axi_csr_werr_resp;
  logic                            dir_csr_scrub_done;
  logic                            dir_csr_ecc_valid;
  dir_ecc_log_t                    dir_csr_ecc;
  logic                            dir_csr_vic_hit;
  logic                            dir_csr_binv_ovf;
  logic                            dir_csr_binv_other;
  logic         [         TRK_W:0] trk_csr_active;
  logic                            snp_csr_stash_offer;
  logic                            snp_csr_stash_accept;
  logic                            snp_csr_stash_decline;
  logic                            csr_dir_purge_valid;
  set_idx_t                        csr_dir_purge_set;
  core_id_t                        csr_dir_purge_core;
  logic                            dir_csr_purge_ready;
  logic                            dir_csr_purge_done;
  retire_mask_t                    dir_csr_retire_valid;
  dir_ecc_log_t                    dir_csr_retire           [NUM_RETIRE];
  logic                            dir_csr_retire_ovf;
  retire_mask_t                    csr_dir_retire_free;

  mhn_csr u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_idx         (SliceIndex),
      .strap_node_id           (NodeId),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq_err                 (irq_err),
      .csr_req_open            (csr_req_open),
      .csr_offline_mask        (csr_offline_mask),
      .csr_dir_victim_enable   (csr_dir_victim_enable),
      .csr_stash_en            (csr_stash_en),
      .req_csr_accept          (req_csr_accept),
      .req_csr_retry           (req_csr_retry),
      .req_csr_err_valid       (req_csr_err_valid),
      .req_csr_err             (req_csr_err),
      .trk_csr_unexp_valid     (trk_csr_unexp_valid),
      .trk_csr_unexp           (trk_csr_unexp),
      .snp_csr_unexp_valid     (snp_csr_unexp_valid),
      .snp_csr_unexp           (snp_csr_unexp),
      .snp_csr_unexp_data_valid(snp_csr_unexp_data_valid),
      .snp_csr_unexp_data      (snp_csr_unexp_data),
      .dat_csr_unexp_valid     (dat_csr_unexp_valid),
      .dat_csr_unexp           (dat_csr_unexp),
      .axi_csr_werr_valid      (axi_csr_werr_valid),
      .axi_csr_werr_addr       (axi_csr_werr_addr),
      .axi_csr_werr_resp       (axi_csr_werr_resp),
      .dir_csr_scrub_done      (dir_csr_scrub_done),
      .dir_csr_ecc_valid       (dir_csr_ecc_valid),
      .dir_csr_ecc             (dir_csr_ecc),
      .dir_csr_vic_hit         (dir_csr_vic_hit),
      .dir_csr_binv_ovf        (dir_csr_binv_ovf),
      .dir_csr_binv_other      (dir_csr_binv_other),
      .trk_csr_active          (trk_csr_active),
      .snp_csr_stash_offer     (snp_csr_stash_offer),
      .snp_csr_stash_accept    (snp_csr_stash_accept),
      .snp_csr_stash_decline   (snp_csr_stash_decline),
      .csr_dir_purge_valid     (csr_dir_purge_valid),
      .csr_dir_purge_set       (csr_dir_purge_set),
      .csr_dir_purge_core      (csr_dir_purge_core),
      .dir_csr_purge_ready     (dir_csr_purge_ready),
      .dir_csr_purge_done      (dir_csr_purge_done),
      .dir_csr_retire_valid    (dir_csr_retire_valid),
      .dir_csr_retire          (dir_csr_retire),
      .dir_csr_retire_ovf      (dir_csr_retire_ovf),
      .csr_dir_retire_free     (csr_dir_retire_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Register model, from the register map
  // ==========================================================================

  // Same codes as the access kinds of the C header
  typedef enum int {
    ACC_RO  = 0,
    ACC_RW  = 1,
    ACC_W1C = 2,
    ACC_WO  = 3,
    ACC_CLR = 4,
    ACC_CNT = 5
  } access_e;

  typedef struct {
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_info_t;

  reg_info_t        info                [int];
  logic      [31:0] value               [int];
  int               error_count;
  int               idle_cycles;
  bit               scrubbed;
  bit               reqerr_valid;
  bit               purge_busy;
  bit               purge_done;
  core_id_t         purge_core;
  int               purge_next_set;
  int               purge_ready_percent;

  function automatic void build_map();
    info[12'h000] = '{"ID", ACC_RO, 32'h4D48_4E11, '1};
    info[12'h004] = '{"STRAPS", ACC_RO, {17'd0, NodeId, 3'd0, SliceIndex}, 32'h0000_7F1F};
    info[12'h008] = '{"CTRL", ACC_RW, 32'h1, 32'h5};
    info[12'h00C] = '{"STATUS", ACC_RO, 32'h0, 32'h7};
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
    info[12'h054] = '{"RETIRE_FREE", ACC_WO, 32'h0, 32'hFF};
    info[12'h060] = '{"CNT_REQ", ACC_CNT, 32'h0, '1};
    info[12'h064] = '{"CNT_RETRY", ACC_CNT, 32'h0, '1};
    info[12'h068] = '{"CNT_BINV_OVF", ACC_CNT, 32'h0, '1};
    info[12'h06C] = '{"CNT_BINV_OTHER", ACC_CNT, 32'h0, '1};
    info[12'h070] = '{"CNT_VIC_HIT", ACC_CNT, 32'h0, '1};
    info[12'h074] = '{"TRK_HWM", ACC_CLR, 32'h0, 32'h7F};
    for (int index = 0; index < NUM_RETIRE; index++) begin
      info[12'h080+4*index] = '{$sformatf("RETIRE%0d", index), ACC_RO, 32'h0, 32'h87FF_000F};
    end
    info[12'h0A0] = '{"CNT_STASH_OFFER", ACC_CNT, 32'h0, '1};
    info[12'h0A4] = '{"CNT_STASH_ACCEPT", ACC_CNT, 32'h0, '1};
    info[12'h0A8] = '{"CNT_STASH_DECLINE", ACC_CNT, 32'h0, '1};
  endfunction

  function automatic void model_reset();
    foreach (info[offset]) value[offset] = info[offset].reset;
    scrubbed     = 1'b0;
    reqerr_valid = 1'b0;
    purge_busy   = 1'b0;
    purge_done   = 1'b0;
  endfunction

  // Registers that follow the testbench's own directory model
  function automatic void model_refresh();
    value[12'h00C] = {29'd0, purge_done, purge_busy, scrubbed};
    for (int index = 0; index < NUM_RETIRE; index++) begin
      value[12'h080+4*index] = {
        dir_csr_retire_valid[index],
        4'd0,
        11'(dir_csr_retire[index].set),
        12'd0,
        4'(dir_csr_retire[index].way)
      };
    end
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
      if (!scrubbed || purge_busy) begin
        value[12'h010][5] = 1'b1;
      end else begin
        purge_busy     = 1'b1;
        purge_done     = 1'b0;
        purge_core     = core_id_t'(value[12'h020]);
        purge_next_set = 0;
      end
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
      ACC_CLR, ACC_CNT: value[offset] = (offset == 12'h074) ? 32'(trk_csr_active) : 0;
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
    model_refresh();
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
        csr_dir_victim_enable !== value[12'h008][0] || csr_stash_en !== value[12'h008][2] ||
        csr_req_open !== scrubbed ||
        (csr_dir_purge_valid && !purge_busy)) begin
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

  // Any of the four sources, several in one cycle: the tracker, snoop
  // responses, snoop data and other DAT in flits, logged in that order
  task automatic pulse_unexp(logic [3:0] sources);
    unexp_log_t logs   [4];
    unexp_log_t first;
    int         events;
    for (int index = 0; index < 4; index++) logs[index] = random_unexp();
    @(negedge clk);
    trk_csr_unexp_valid      = sources[0];
    trk_csr_unexp            = logs[0];
    snp_csr_unexp_valid      = sources[1];
    snp_csr_unexp            = logs[1];
    snp_csr_unexp_data_valid = sources[2];
    snp_csr_unexp_data       = logs[2];
    dat_csr_unexp_valid      = sources[3];
    dat_csr_unexp            = logs[3];
    @(negedge clk);
    trk_csr_unexp_valid      = 1'b0;
    snp_csr_unexp_valid      = 1'b0;
    snp_csr_unexp_data_valid = 1'b0;
    dat_csr_unexp_valid      = 1'b0;
    events                   = $countones(sources);
    if (events == 0) return;
    first = logs[3];
    for (int index = 2; index >= 0; index--) begin
      if (sources[index]) first = logs[index];
    end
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

  task automatic pulse_counts(int accepts, int retries, int vic_hits = 0, int overflows = 0,
                              int others = 0);
    int longest;
    longest = accepts;
    if (retries > longest) longest = retries;
    if (vic_hits > longest) longest = vic_hits;
    if (overflows > longest) longest = overflows;
    if (others > longest) longest = others;
    for (int index = 0; index < longest; index++) begin
      @(negedge clk);
      req_csr_accept     = index < accepts;
      req_csr_retry      = index < retries;
      dir_csr_vic_hit    = index < vic_hits;
      dir_csr_binv_ovf   = index < overflows;
      dir_csr_binv_other = index < others;
    end
    @(negedge clk);
    req_csr_accept     = 1'b0;
    req_csr_retry      = 1'b0;
    dir_csr_vic_hit    = 1'b0;
    dir_csr_binv_ovf   = 1'b0;
    dir_csr_binv_other = 1'b0;
    value[12'h060] += accepts;
    value[12'h064] += retries;
    value[12'h068] += overflows;
    value[12'h06C] += others;
    value[12'h070] += vic_hits;
  endtask

  task automatic pulse_stash(int offers, int accepts, int declines);
    int longest;
    longest = offers;
    if (accepts > longest) longest = accepts;
    if (declines > longest) longest = declines;
    for (int index = 0; index < longest; index++) begin
      @(negedge clk);
      snp_csr_stash_offer   = index < offers;
      snp_csr_stash_accept  = index < accepts;
      snp_csr_stash_decline = index < declines;
    end
    @(negedge clk);
    snp_csr_stash_offer   = 1'b0;
    snp_csr_stash_accept  = 1'b0;
    snp_csr_stash_decline = 1'b0;
    value[12'h0A0] += offers;
    value[12'h0A4] += accepts;
    value[12'h0A8] += declines;
  endtask

  // The retire table as the directory would hold it
  task automatic retire_install(int index, logic [10:0] set, logic [3:0] way);
    @(negedge clk);
    dir_csr_retire_valid[index] = 1'b1;
    dir_csr_retire[index].set   = set_idx_t'(set);
    dir_csr_retire[index].way   = way;
  endtask

  task automatic pulse_retire_overflow();
    @(negedge clk);
    dir_csr_retire_ovf = 1'b1;
    @(negedge clk);
    dir_csr_retire_ovf = 1'b0;
    value[12'h010][4]  = 1'b1;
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
    dir_csr_retire_valid = '0;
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
  // Directory model: purge port and retire table frees
  // ==========================================================================

  logic [PurgeDelay-1:0] purge_pipe;

  // Like the directory, the model takes an operation at most every other cycle
  always @(negedge clk) begin
    dir_csr_purge_ready <= rst_n && !purge_pipe[0] && ($urandom_range(99) < purge_ready_percent);
  end

  // Each purge operation decides PurgeDelay cycles after its acceptance, in
  // order. The walk ends with the decision of the last set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_pipe         <= '0;
      dir_csr_purge_done <= 1'b0;
    end else begin
      if (csr_dir_purge_valid && dir_csr_purge_ready) begin
        if (!purge_busy || (int'(csr_dir_purge_set) != purge_next_set) ||
            (csr_dir_purge_core != purge_core)) begin
          $error("purge operation on set %0d core %0d, expected set %0d core %0d (busy %b)",
                 csr_dir_purge_set, csr_dir_purge_core, purge_next_set, purge_core, purge_busy);
          error_count++;
        end
        purge_next_set++;
      end
      if (dir_csr_purge_done && (purge_pipe == '0) && (purge_next_set == NUM_SETS)) begin
        purge_busy = 1'b0;
        purge_done = 1'b1;
      end
      purge_pipe <= {purge_pipe[PurgeDelay-2:0], csr_dir_purge_valid && dir_csr_purge_ready};
      dir_csr_purge_done <= purge_pipe[PurgeDelay-1];
      for (int index = 0; index < NUM_RETIRE; index++) begin
        if (csr_dir_retire_free[index]) dir_csr_retire_valid[index] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // C header
  // ==========================================================================

  string          header_path;
  int             header_offset[string];
  logic    [31:0] header_reset [string];
  access_e        header_access[string];

  function automatic bit ends_with(string text, string suffix);
    if (text.len() < suffix.len()) return 1'b0;
    return text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  function automatic string strip(string text, string suffix);
    return text.substr(0, text.len() - suffix.len() - 1);
  endfunction

  // Offsets, reset values and access kinds, read from the header text
  function automatic void read_header();
    int           file;
    string        line;
    string        name;
    string        text;
    logic  [31:0] number;
    file = $fopen(header_path, "r");
    if (file == 0) begin
      $error("cannot open the register header %s", header_path);
      error_count++;
      return;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if ($sscanf(line, "#define MHN_%s %s", name, text) != 2) continue;
      if (ends_with(name, "_ACCESS")) begin
        access_e kind;
        kind = access_e'(-1);
        if (text == "MHN_ACCESS_RO") kind = ACC_RO;
        if (text == "MHN_ACCESS_RW") kind = ACC_RW;
        if (text == "MHN_ACCESS_W1C") kind = ACC_W1C;
        if (text == "MHN_ACCESS_WO") kind = ACC_WO;
        if (text == "MHN_ACCESS_CLR") kind = ACC_CLR;
        if (text == "MHN_ACCESS_CNT") kind = ACC_CNT;
        if (int'(kind) < 0) begin
          $error("header: %s has an unknown access %s", name, text);
          error_count++;
        end
        header_access[strip(name, "_ACCESS")] = kind;
        continue;
      end
      if (!ends_with(name, "_OFFSET") && !ends_with(name, "_RESET")) continue;
      if ($sscanf(text, "0x%h", number) != 1) begin
        $error("header: cannot read the value of %s (%s)", name, text);
        error_count++;
        continue;
      end
      if (ends_with(name, "_OFFSET")) header_offset[strip(name, "_OFFSET")] = int'(number);
      else header_reset[strip(name, "_RESET")] = number;
    end
    $fclose(file);
  endfunction

  // The header against the register map of the specification
  function automatic void check_header_map();
    int matched;
    matched = 0;
    if (header_offset.size() == 0) begin
      $error("header: no register offset found");
      error_count++;
    end
    foreach (header_offset[name]) begin
      int offset;
      offset = header_offset[name];
      if (!info.exists(offset) || info[offset].name != name) begin
        $error("header: %s at %h is not in the register map", name, offset);
        error_count++;
        continue;
      end
      matched++;
      if (!header_access.exists(name) || header_access[name] != info[offset].access) begin
        $error("header: access of %s differs from the register map", name);
        error_count++;
      end
      if (name == "STRAPS") begin
        if (header_reset.exists(name)) begin
          $error("header: STRAPS follows the straps and has no fixed reset");
          error_count++;
        end
      end else if (!header_reset.exists(name) || header_reset[name] !== info[offset].reset) begin
        $error("header: reset of %s differs from the register map", name);
        error_count++;
      end
    end
    if (matched != info.size()) begin
      $error("header: %0d of %0d registers of the map found", matched, info.size());
      error_count++;
    end
    $display("header: %0d registers checked against the register map", matched);
  endfunction

  // Every register after reset against the header's reset value. STRAPS is
  // compared with the strap pins, which it follows.
  task automatic check_header_resets();
    logic [31:0] data;
    logic [31:0] expected;
    foreach (header_offset[name]) begin
      apb_read(12'(header_offset[name]), data);
      expected = header_reset.exists(name) ? header_reset[name] : info[12'h004].reset;
      if (data !== expected) begin
        $error("%s reads %h after reset, header reset %h", name, data, expected);
        error_count++;
      end
    end
  endtask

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
    for (int offset = 12'h058; offset < 12'h060; offset += 4) begin
      apb_write(12'(offset), '1);
      check_reg(12'(offset), "unmapped");
    end
    apb_write(12'h078, '1);
    check_reg(12'h078, "unmapped");
    apb_write(12'h07C, '1);
    check_reg(12'h07C, "unmapped");
    apb_write(12'h0AC, '1);
    check_reg(12'h0AC, "unmapped");
    apb_write(12'h0FC, '1);
    check_reg(12'h0FC, "unmapped");
    apb_write(12'hFFC, '1);
    check_reg(12'hFFC, "unmapped");
    // Byte strobes
    apb_write(12'h018, 32'hA5A5_A5A5, 4'b0101);
    check_reg(12'h018, "strobes");
    apb_write(12'h01C, 32'h1234_5678, 4'b1000);
    check_reg(12'h01C, "strobes");
    apb_write(12'h014, 32'h3F, 4'b0000);
    check_reg(12'h014, "no strobe");
    // CTRL: victim and stash enables, and PURGE_START reads 0
    apb_write(12'h008, 32'h0);
    check_reg(12'h008, "CTRL");
    apb_write(12'h008, 32'h4);
    check_all("CTRL.STASH_EN set");
    apb_write(12'h008, 32'h0, 4'b1110);
    check_all("CTRL without strobe 0");
    apb_write(12'h008, 32'hFFFF_FFF9);
    check_all("CTRL.STASH_EN cleared by ones elsewhere");
    apb_write(12'h008, 32'h5);
    check_all("CTRL with both enables");
    apb_write(12'h008, 32'h1);
    check_reg(12'h008, "CTRL");
    apb_read(12'h008, data);
  endtask

  // The enable follows CTRL from the cycle after the access phase
  task automatic run_stash_enable_timing();
    for (int round = 0; round < 2; round++) begin
      logic [31:0] data;
      data = round[0] ? 32'h1 : 32'h5;
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = 12'h008;
      apb_pwdata = data;
      apb_pstrb = 4'h1;
      @(negedge clk);
      apb_penable = 1'b1;
      if (csr_stash_en !== !data[2]) begin
        $error("CTRL write: csr_stash_en %b changed before the access phase", csr_stash_en);
        error_count++;
      end
      @(posedge clk);
      model_write(12'h008, data, 4'h1);
      @(negedge clk);
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      if (csr_stash_en !== data[2]) begin
        $error("CTRL write: csr_stash_en %b in the cycle after the access phase", csr_stash_en);
        error_count++;
      end
    end
    check_all("stash enable timing");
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

    // Unexpected flits from every source, up to four in one cycle
    pulse_unexp(4'b1000);
    pulse_unexp(4'b1111);
    pulse_unexp(4'b0010);
    check_all("unexpected log");
    apb_write(12'h010, 32'h2);
    pulse_unexp(4'b1100);
    check_all("unexpected log of snoop data before DAT in");
    apb_write(12'h010, 32'h2);
    pulse_unexp(4'b0110);
    check_all("unexpected log of a response with snoop data");
    apb_write(12'h010, 32'h2);
    pulse_unexp(4'b1110);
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
    pulse_counts(5, 3, 4, 2, 6);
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

    // Stash counters, each on its own and together
    pulse_stash(7, 3, 4);
    pulse_stash(0, 2, 0);
    pulse_stash(1, 0, 5);
    check_all("stash counters");
    apb_write(12'h0A4, 32'h0, 4'b0000);
    check_all("stash accept counter cleared without strobes");
    apb_write(12'h0A8, 32'hFFFF_FFFF);
    check_all("stash decline counter cleared");
    run_counter_clear_race(12'h0A0);
    run_counter_clear_race(12'h0A4);
    run_counter_clear_race(12'h0A8);
    force u_dut.counter[7] = 32'hFFFF_FFFF;
    @(negedge clk);
    release u_dut.counter[7];
    value[12'h0A8] = 32'hFFFF_FFFF;
    pulse_stash(0, 0, 2);
    check_all("stash counter wrap");
  endtask

  // Every stash event fires in the access phase of a write to one counter.
  // That counter ends at zero and the other two count the event.
  task automatic run_counter_clear_race(logic [11:0] addr);
    pulse_stash(2, 2, 2);
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = addr;
    apb_pwdata = 32'h0;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable           = 1'b1;
    snp_csr_stash_offer   = 1'b1;
    snp_csr_stash_accept  = 1'b1;
    snp_csr_stash_decline = 1'b1;
    @(negedge clk);
    apb_psel              = 1'b0;
    apb_penable           = 1'b0;
    snp_csr_stash_offer   = 1'b0;
    snp_csr_stash_accept  = 1'b0;
    snp_csr_stash_decline = 1'b0;
    value[12'h0A0] += 1;
    value[12'h0A4] += 1;
    value[12'h0A8] += 1;
    value[int'(addr)] = 0;
    check_all($sformatf("stash event in the cycle of a write to %h", addr));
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
    check_all("refusal cleared");
  endtask

  task automatic wait_purge_end(string what);
    int cycles;
    cycles = 0;
    while (purge_busy && (cycles < PurgeCycleLimit)) begin
      @(negedge clk);
      cycles++;
      idle_cycles = 0;
    end
    if (purge_busy) begin
      $fatal(1, "%s: the purge walk did not end within %0d cycles", what, PurgeCycleLimit);
    end
    repeat (2) @(negedge clk);
    if (purge_next_set != NUM_SETS) begin
      $error("%s: %0d purge operations, expected %0d", what, purge_next_set, NUM_SETS);
      error_count++;
    end
    check_all(what);
  endtask

  task automatic run_purge();
    // Start with the port held, then a start while busy is refused and a new
    // target waits for the next start
    apb_write(12'h020, 32'h2A);
    purge_ready_percent = 0;
    apb_write(12'h008, 32'h3);
    check_all("purge started");
    apb_write(12'h020, 32'h05);
    apb_write(12'h008, 32'h3);
    check_all("purge start while busy");
    purge_ready_percent = 60;
    wait_purge_end("purge done");
    apb_write(12'h010, 32'h20);

    // A second purge clears PURGE_DONE and runs with the port always ready
    purge_ready_percent = 100;
    apb_write(12'h008, 32'h3);
    check_all("second purge started");
    wait_purge_end("second purge done");
  endtask

  task automatic run_retire();
    retire_install(0, 11'h123, 4'h5);
    retire_install(3, 11'h7FF, 4'hF);
    retire_install(7, 11'h001, 4'h0);
    check_all("retire table");
    apb_write(12'h054, 32'h08);
    check_all("retire entry 3 freed");
    apb_write(12'h054, 32'h01, 4'b0000);
    check_all("retire free without strobe");
    for (int index = 0; index < NUM_RETIRE; index++) begin
      retire_install(index, 11'($urandom), 4'($urandom));
    end
    pulse_retire_overflow();
    check_all("retire table full and overflow");
    apb_write(12'h054, 32'hFF);
    check_all("retire table emptied");
    apb_write(12'h010, 32'h10);
    check_all("overflow cleared");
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
        if (addr == 12'h008) apb_write(addr, $urandom & 32'h5, 4'($urandom));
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
      end else if (pick < 86) begin
        pulse_counts($urandom_range(4), $urandom_range(4), $urandom_range(3), $urandom_range(2),
                     $urandom_range(2));
      end else if (pick < 88) begin
        pulse_stash($urandom_range(4), $urandom_range(3), $urandom_range(3));
      end else if (pick < 90) begin
        retire_install($urandom_range(NUM_RETIRE - 1), 11'($urandom), 4'($urandom));
      end else if (pick < 92) begin
        pulse_retire_overflow();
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
    error_count              = 0;
    idle_cycles              = 0;
    rst_n                    = 1'b0;
    apb_psel                 = 1'b0;
    apb_penable              = 1'b0;
    apb_pwrite               = 1'b0;
    apb_paddr                = '0;
    apb_pwdata               = '0;
    apb_pstrb                = '0;
    apb_pprot                = '0;
    req_csr_accept           = 1'b0;
    req_csr_retry            = 1'b0;
    req_csr_err_valid        = 1'b0;
    req_csr_err              = '0;
    trk_csr_unexp_valid      = 1'b0;
    trk_csr_unexp            = '0;
    snp_csr_unexp_valid      = 1'b0;
    snp_csr_unexp            = '0;
    snp_csr_unexp_data_valid = 1'b0;
    snp_csr_unexp_data       = '0;
    dat_csr_unexp_valid      = 1'b0;
    dat_csr_unexp            = '0;
    axi_csr_werr_valid       = 1'b0;
    axi_csr_werr_addr        = '0;
    axi_csr_werr_resp        = '0;
    dir_csr_scrub_done       = 1'b0;
    dir_csr_ecc_valid        = 1'b0;
    dir_csr_ecc              = '0;
    dir_csr_vic_hit          = 1'b0;
    dir_csr_binv_ovf         = 1'b0;
    dir_csr_binv_other       = 1'b0;
    dir_csr_retire_ovf       = 1'b0;
    dir_csr_retire_valid     = '0;
    for (int index = 0; index < NUM_RETIRE; index++) dir_csr_retire[index] = '0;
    snp_csr_stash_offer   = 1'b0;
    snp_csr_stash_accept  = 1'b0;
    snp_csr_stash_decline = 1'b0;
    trk_csr_active        = '0;
    purge_ready_percent   = 70;
    purge_next_set        = 0;
    purge_core            = '0;
    if (!$value$plusargs("regs_header=%s", header_path)) header_path = "sw/mhn_regs.h";
    build_map();
    read_header();
    check_header_map();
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

    // A read in the first cycle after reset
    do_reset();
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = 12'h000;
    apb_pstrb  = 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_prdata !== info[12'h000].reset) begin
      $error("first read after reset: pready %b, ID %h", apb_pready, apb_prdata);
      error_count++;
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;

    do_reset();
    check_header_resets();
    check_all("reset values");
    run_access_types();
    run_stash_enable_timing();
    do_reset();
    run_logs();
    run_event_clear_race();
    run_counters();
    run_purge_and_scrub();
    run_purge();
    run_retire();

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
