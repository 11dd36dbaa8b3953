// ============================================================================
// tb_mhn_axi.sv : Directed and random test of mhn_axi
// ============================================================================

module tb_mhn_axi;
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int RandomCycles = 16000;
  localparam int ResetCycle = 6000;
  localparam int WatchdogLimit = 2000;
  localparam int NumWriteIds = 16;
  localparam int HotLines = 6;
  localparam slice_idx_t SliceIndex = 5'h13;
  localparam int SlotBase = 1 << (AGENT_W - 1);

  typedef struct {
    int     serial;
    agent_t agent;
    line_t  line;
    logic   want_bresp;
    int     earlier;
    int     id;
    int     issue_cycle;
  } write_t;

  typedef struct {
    logic       is_error_log;
    agent_t     agent;
    resp_err_e  err;
    pa_t        addr;
    logic [1:0] resp;
  } b_result_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic        [  AXI_ID_W-1:0] m_axi_awid;
  logic        [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic        [           7:0] m_axi_awlen;
  logic        [           2:0] m_axi_awsize;
  logic        [           1:0] m_axi_awburst;
  logic                         m_axi_awlock;
  logic        [           3:0] m_axi_awcache;
  logic        [           2:0] m_axi_awprot;
  logic        [           3:0] m_axi_awqos;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic        [  AXI_ID_W-1:0] m_axi_bid;
  logic        [           1:0] m_axi_bresp;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic        [  AXI_ID_W-1:0] m_axi_arid;
  logic        [AXI_ADDR_W-1:0] m_axi_araddr;
  logic        [           7:0] m_axi_arlen;
  logic        [           2:0] m_axi_arsize;
  logic        [           1:0] m_axi_arburst;
  logic                         m_axi_arlock;
  logic        [           3:0] m_axi_arcache;
  logic        [           2:0] m_axi_arprot;
  logic        [           3:0] m_axi_arqos;
  logic                         trk_axi_ar_valid;
  trk_axi_ar_t                  trk_axi_ar;
  logic                         axi_trk_ar_ready;
  logic                         trk_axi_aw_valid;
  trk_axi_aw_t                  trk_axi_aw;
  logic                         axi_trk_aw_ready;
  logic                         axi_trk_b_valid;
  axi_trk_b_t                   axi_trk_b;
  logic                         axi_dat_wq_valid;
  logic        [  DATBUF_W-1:0] axi_dat_wq_line;
  logic                         axi_csr_werr_valid;
  pa_t                          axi_csr_werr_addr;
  logic        [           1:0] axi_csr_werr_resp;

  mhn_axi u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .strap_slice_idx   (SliceIndex),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .trk_axi_ar_valid  (trk_axi_ar_valid),
      .trk_axi_ar        (trk_axi_ar),
      .axi_trk_ar_ready  (axi_trk_ar_ready),
      .trk_axi_aw_valid  (trk_axi_aw_valid),
      .trk_axi_aw        (trk_axi_aw),
      .axi_trk_aw_ready  (axi_trk_aw_ready),
      .axi_trk_b_valid   (axi_trk_b_valid),
      .axi_trk_b         (axi_trk_b),
      .axi_dat_wq_valid  (axi_dat_wq_valid),
      .axi_dat_wq_line   (axi_dat_wq_line),
      .axi_csr_werr_valid(axi_csr_werr_valid),
      .axi_csr_werr_addr (axi_csr_werr_addr),
      .axi_csr_werr_resp (axi_csr_werr_resp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test state
  // ==========================================================================

  int        error_count;
  int        cycle;
  int        idle_cycles;
  bit        traffic_on;
  bit        directed_mode;
  bit        b_hold;
  bit        reset_last;
  int        reads_accepted;
  int        ar_percent;
  int        aw_percent;
  int        arready_percent;
  int        awready_percent;
  int        b_percent;
  int        write_serial;
  int        reads_done;
  int        writes_done;
  int        reads_blocked;
  int        ids_reused;
  int        pool_full_cycles;

  line_t     hot_lines        [   HotLines];
  write_t    writes           [int];
  int        entry_order      [          $];
  int        issued           [NumWriteIds] [$];
  int        line_writes      [     line_t];
  int        ar_expected      [          $];
  line_t     ar_lines         [          $];
  b_result_t b_expected       [          $];
  int        b_current_id;

  // Address built from the architecture: PA[10:6] is the slice index XOR the fold
  function automatic pa_t expected_addr(line_t line);
    logic [39:0] padded;
    logic [ 4:0] fold;
    padded = 40'(line);
    fold   = '0;
    for (int group = 0; group < 8; group++) begin
      fold ^= padded[group*5+:5];
    end
    return {line, SliceIndex ^ fold, 6'b0};
  endfunction

  function automatic resp_err_e expected_err(logic [1:0] resp);
    case (resp)
      2'b10:   return ERR_DERR;
      2'b11:   return ERR_NDERR;
      default: return ERR_OK;
    endcase
  endfunction

  function automatic line_t random_line();
    if ($urandom_range(3) != 0) begin
      return hot_lines[$urandom_range(HotLines-1)];
    end
    return line_t'({$urandom, $urandom});
  endfunction

  function automatic int outstanding(line_t line);
    if (!line_writes.exists(line)) begin
      return 0;
    end
    return line_writes[line];
  endfunction

  // ==========================================================================
  // Tracker side
  // ==========================================================================

  // Reads, held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_last = 1'b1;
      if (!directed_mode) begin
        trk_axi_ar_valid <= 1'b0;
        trk_axi_ar       <= '0;
      end
    end else begin
      if (trk_axi_ar_valid && axi_trk_ar_ready) begin
        reads_accepted++;
        if (outstanding(trk_axi_ar.line) != 0) begin
          $error("read of line %h accepted with %0d writes outstanding", trk_axi_ar.line,
                 outstanding(trk_axi_ar.line));
          error_count++;
        end
        ar_expected.push_back(int'(trk_axi_ar.trk));
        ar_lines.push_back(trk_axi_ar.line);
      end
      if (trk_axi_ar_valid && !axi_trk_ar_ready) begin
        if (outstanding(trk_axi_ar.line) != 0) begin
          reads_blocked++;
        end else if (!(m_axi_arvalid && !m_axi_arready) && !reset_last &&
                     !(trk_axi_aw_valid && trk_axi_aw.line == trk_axi_ar.line)) begin
          $error("read of line %h refused with nothing in its way", trk_axi_ar.line);
          error_count++;
        end
      end
      reset_last = 1'b0;
      if (directed_mode || (trk_axi_ar_valid && !axi_trk_ar_ready)) begin
        // the request is held, or driven by a directed sequence
      end else if (traffic_on && $urandom_range(99) < ar_percent) begin
        trk_axi_ar_valid <= 1'b1;
        trk_axi_ar.trk <= trk_idx_t'($urandom_range(NUM_TRK - 1));
        trk_axi_ar.line <= ($urandom_range(1) == 0) ? random_line() : line_t'({$urandom, $urandom});
      end else begin
        trk_axi_ar_valid <= 1'b0;
      end
    end
  end

  // Writes, held until entered
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!directed_mode) begin
        trk_axi_aw_valid <= 1'b0;
        trk_axi_aw       <= '0;
      end
    end else begin
      if (axi_dat_wq_valid !== (trk_axi_aw_valid && axi_trk_aw_ready) ||
          (axi_dat_wq_valid && axi_dat_wq_line !== trk_axi_aw.buf_line)) begin
        $error("W queue push does not match the write entry");
        error_count++;
      end
      if (trk_axi_aw_valid && axi_trk_aw_ready) begin
        write_t entry;
        entry.serial      = write_serial++;
        entry.agent       = trk_axi_aw.agent;
        entry.line        = trk_axi_aw.line;
        entry.want_bresp  = trk_axi_aw.want_bresp;
        entry.earlier     = -1;
        entry.id          = -1;
        entry.issue_cycle = 0;
        // The newest earlier write of the line that is still outstanding
        foreach (writes[serial]) begin
          if (writes[serial].line == entry.line) begin
            entry.earlier = serial;
          end
        end
        writes[entry.serial] = entry;
        entry_order.push_back(entry.serial);
        line_writes[entry.line] = outstanding(entry.line) + 1;
      end
      if (directed_mode || (trk_axi_aw_valid && !axi_trk_aw_ready)) begin
        // the request is held, or driven by a directed sequence
      end else if (traffic_on && $urandom_range(99) < aw_percent) begin
        trk_axi_aw_valid    <= 1'b1;
        trk_axi_aw.line     <= random_line();
        trk_axi_aw.buf_line <= DATBUF_W'($urandom);
        // Slots enter their writes without a BRESP
        if ($urandom_range(99) < 15) begin
          trk_axi_aw.agent      <= slot_agent($urandom_range(NUM_BINV - 1));
          trk_axi_aw.want_bresp <= 1'b0;
        end else begin
          trk_axi_aw.agent      <= agent_t'($urandom_range(NUM_TRK - 1));
          trk_axi_aw.want_bresp <= 1'($urandom_range(1));
        end
      end else begin
        trk_axi_aw_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  always @(posedge clk) begin
    if (cycle % 500 == 0) begin
      ar_percent      = $urandom_range(10, 80);
      aw_percent      = $urandom_range(10, 80);
      arready_percent = $urandom_range(20, 100);
      awready_percent = $urandom_range(20, 100);
      b_percent       = $urandom_range(5, 60);
    end
    if (directed_mode) begin
      arready_percent = 100;
      awready_percent = 100;
    end
    m_axi_arready <= ($urandom_range(99) < arready_percent);
    m_axi_awready <= ($urandom_range(99) < awready_percent);
  end

  // AR: in acceptance order, in the cycle after acceptance when the register is free
  logic ar_accept_last;
  logic ar_busy_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_accept_last = 1'b0;
      ar_busy_last   = 1'b0;
    end else begin
      if (ar_accept_last && !m_axi_arvalid) begin
        $error("ARVALID low in the cycle after a read was accepted");
        error_count++;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        idle_cycles = 0;
        reads_done++;
        if (ar_expected.size() == 0) begin
          $error("AR with no read accepted");
          error_count++;
        end else begin
          int    trk;
          line_t line;
          trk  = ar_expected.pop_front();
          line = ar_lines.pop_front();
          if (m_axi_arid !== AXI_ID_W'(trk) || m_axi_araddr !== expected_addr(line)) begin
            $error("AR id %0d addr %h, expected %0d %h", m_axi_arid, m_axi_araddr, trk,
                   expected_addr(line));
            error_count++;
          end
        end
      end
      if (m_axi_arvalid && (m_axi_arlen !== 8'd1 || m_axi_arsize !== 3'd5 ||
                            m_axi_arburst !== 2'b01 || m_axi_arlock !== 1'b0 ||
                            m_axi_arcache !== 4'b0011 || m_axi_arprot !== 3'b000 ||
                            m_axi_arqos !== 4'h0)) begin
        $error("AR attributes wrong");
        error_count++;
      end
      ar_accept_last = trk_axi_ar_valid && axi_trk_ar_ready;
    end
  end

  // AW: in entry order, one ID per line among outstanding writes
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      idle_cycles = 0;
      if (entry_order.size() == 0) begin
        $error("AW with no write entered");
        error_count++;
      end else begin
        int     serial;
        write_t entry;
        serial = entry_order.pop_front();
        entry  = writes[serial];
        if (m_axi_awaddr !== expected_addr(entry.line) || m_axi_awid >= NumWriteIds) begin
          $error("AW id %0d addr %h, expected line %h", m_axi_awid, m_axi_awaddr, expected_addr(
                 entry.line));
          error_count++;
        end
        if (entry.earlier >= 0 && writes.exists(entry.earlier)) begin
          ids_reused++;
          if (writes[entry.earlier].id != int'(m_axi_awid)) begin
            $error("write to line %h took ID %0d while an earlier one holds ID %0d", entry.line,
                   m_axi_awid, writes[entry.earlier].id);
            error_count++;
          end
        end
        foreach (writes[other]) begin
          if (writes[other].id == int'(m_axi_awid) && writes[other].line != entry.line) begin
            $error("ID %0d shared by lines %h and %h", m_axi_awid, entry.line, writes[other].line);
            error_count++;
          end
        end
        if (m_axi_awlen !== 8'd1 || m_axi_awsize !== 3'd5 || m_axi_awburst !== 2'b01 ||
            m_axi_awlock !== 1'b0 || m_axi_awcache !== 4'b0011 || m_axi_awprot !== 3'b000 ||
            m_axi_awqos !== 4'h0) begin
          $error("AW attributes wrong");
          error_count++;
        end
        writes[serial].id          = int'(m_axi_awid);
        writes[serial].issue_cycle = cycle;
        if (m_axi_awid < NumWriteIds) begin
          issued[m_axi_awid].push_back(serial);
        end
      end
    end
  end

  // B: in order per ID, any order across IDs, with errors
  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
      m_axi_bid    <= '0;
      m_axi_bresp  <= '0;
      b_current_id = -1;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        int        serial;
        write_t    entry;
        b_result_t result;
        idle_cycles = 0;
        writes_done++;
        serial = issued[b_current_id].pop_front();
        entry  = writes[serial];
        writes.delete(serial);
        line_writes[entry.line]--;
        if (line_writes[entry.line] == 0) begin
          line_writes.delete(entry.line);
        end
        result.is_error_log = !entry.want_bresp;
        result.agent        = entry.agent;
        result.err          = expected_err(m_axi_bresp);
        result.addr         = expected_addr(entry.line);
        result.resp         = m_axi_bresp;
        if (entry.want_bresp || m_axi_bresp[1]) begin
          b_expected.push_back(result);
        end
        b_current_id = -1;
      end
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        m_axi_bvalid <= 1'b0;
        if (!b_hold && $urandom_range(99) < b_percent) begin
          int start;
          start = $urandom_range(NumWriteIds - 1);
          for (int step = 0; step < NumWriteIds; step++) begin
            int id;
            id = (start + step) % NumWriteIds;
            if (b_current_id < 0 && issued[id].size() != 0 &&
                cycle - writes[issued[id][0]].issue_cycle > 4) begin
              b_current_id = id;
            end
          end
        end
        if (b_current_id >= 0) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(b_current_id);
          m_axi_bresp  <= ($urandom_range(7) == 0) ? 2'($urandom_range(3)) : 2'b00;
        end
      end
    end
  end

  // Results go to the tracker or, with no tracker waiting, to the error log
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_trk_b_valid || axi_csr_werr_valid) begin
        if (b_expected.size() == 0) begin
          $error("write result with none expected");
          error_count++;
        end else begin
          b_result_t expected;
          expected = b_expected.pop_front();
          if (expected.is_error_log) begin
            if (!axi_csr_werr_valid || axi_trk_b_valid || axi_csr_werr_addr !== expected.addr ||
                axi_csr_werr_resp !== expected.resp) begin
              $error("write error log %b addr %h resp %0d, expected addr %h resp %0d",
                     axi_csr_werr_valid, axi_csr_werr_addr, axi_csr_werr_resp, expected.addr,
                     expected.resp);
              error_count++;
            end
          end else begin
            if (!axi_trk_b_valid || axi_csr_werr_valid || axi_trk_b.agent !== expected.agent ||
                axi_trk_b.err !== expected.err) begin
              $error("write result agent %0d err %0d, expected %0d %0d", axi_trk_b.agent,
                     axi_trk_b.err, expected.agent, expected.err);
              error_count++;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Watchdog and reset checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      idle_cycles++;
      if (m_axi_awvalid || m_axi_arvalid || entry_order.size() != 0 || writes.size() != 0) begin
        if (idle_cycles > WatchdogLimit && !b_hold) begin
          $fatal(1, "no progress for %0d cycles", idle_cycles);
        end
      end else begin
        idle_cycles = 0;
      end
      if (trk_axi_aw_valid && !axi_trk_aw_ready && !b_hold) begin
        pool_full_cycles++;
      end
    end else if (axi_trk_ar_ready !== 1'b0 || axi_trk_aw_ready !== 1'b0 || m_axi_bready !== 1'b0 ||
                 m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || axi_trk_b_valid !== 1'b0 ||
                 axi_csr_werr_valid !== 1'b0 || axi_dat_wq_valid !== 1'b0) begin
      $error("valid or ready output high in reset");
      error_count++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic clear_model();
    writes.delete();
    entry_order.delete();
    line_writes.delete();
    ar_expected.delete();
    ar_lines.delete();
    b_expected.delete();
    for (int id = 0; id < NumWriteIds; id++) begin
      issued[id].delete();
    end
  endtask

  task automatic drain(string phase);
    int limit;
    traffic_on = 1'b0;
    limit      = 0;
    while ((writes.size() != 0 || ar_expected.size() != 0 || trk_axi_ar_valid ||
            trk_axi_aw_valid) && limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    repeat (10) @(posedge clk);
    if (writes.size() != 0 || ar_expected.size() != 0 || b_expected.size() != 0) begin
      $error("%s: not drained: %0d writes, %0d reads, %0d results left", phase, writes.size(),
             ar_expected.size(), b_expected.size());
      error_count++;
    end
  endtask

  // Directed writes hold their request until it is entered
  task automatic present_write(line_t line, agent_t agent, logic want_bresp);
    trk_axi_aw_valid      <= 1'b1;
    trk_axi_aw.agent      <= agent;
    trk_axi_aw.line       <= line;
    trk_axi_aw.buf_line   <= DATBUF_W'(agent);
    trk_axi_aw.want_bresp <= want_bresp;
  endtask

  task automatic wait_entered(int limit, output bit taken);
    taken = 1'b0;
    for (int wait_cycle = 0; wait_cycle < limit && !taken; wait_cycle++) begin
      @(posedge clk);
      taken = axi_trk_aw_ready;
    end
    if (taken) begin
      trk_axi_aw_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic enter_write(line_t line, agent_t agent, logic want_bresp, string what);
    bit taken;
    present_write(line, agent, want_bresp);
    wait_entered(20, taken);
    if (!taken) begin
      $error("%s refused", what);
      error_count++;
    end
  endtask

  // A write refused while B is held must go in once B is released
  task automatic refused_until_bresp(line_t line, agent_t agent, string what);
    bit taken;
    present_write(line, agent, 1'b1);
    wait_entered(20, taken);
    if (taken) begin
      $error("%s entered", what);
      error_count++;
    end
    b_hold = 1'b0;
    wait_entered(1000, taken);
    if (!taken) begin
      $error("%s never entered after BRESP", what);
      error_count++;
    end
  endtask

  function automatic agent_t slot_agent(int slot);
    return agent_t'(SlotBase + slot);
  endfunction

  // Every slot and the tracker of the same low index write the same line, the
  // slot first. The tracker gets its BRESP and the slot never does, and every
  // slot write that fails is logged with its address.
  task automatic directed_slot_writes();
    line_t base;
    base          = 37'h0_0abc_0100;
    b_hold        = 1'b1;
    directed_mode = 1'b1;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      enter_write(base + line_t'(slot), slot_agent(slot), 1'b0, "write by a slot");
      enter_write(base + line_t'(slot), agent_t'(slot), 1'b1, "write by a tracker");
    end
    b_hold        = 1'b0;
    directed_mode = 1'b0;
    drain("slot writes");
    for (int round = 0; round < 20; round++) begin
      b_hold        = 1'b1;
      directed_mode = 1'b1;
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        enter_write(base + line_t'(slot + 8 * round), slot_agent(slot), 1'b0, "write by a slot");
      end
      b_hold        = 1'b0;
      directed_mode = 1'b0;
      drain("slot writes");
    end
  endtask

  // Sixteen lines take every ID, so a seventeenth line waits for a BRESP while
  // a line that holds an ID does not; a fifth write to one line also waits
  task automatic directed_pool_full();
    line_t base;
    base          = 37'h0_1234_5000;
    b_hold        = 1'b1;
    directed_mode = 1'b1;
    for (int index = 0; index < NumWriteIds; index++) begin
      enter_write(base + line_t'(index), trk_idx_t'(index), 1'b1, "write with IDs free");
    end
    for (int index = 0; index < 3; index++) begin
      enter_write(base + line_t'(2), trk_idx_t'(21 + index), 1'b0, "write to a line with an ID");
    end

    // A read of a written line waits for its BRESP
    trk_axi_ar_valid <= 1'b1;
    trk_axi_ar.trk   <= trk_idx_t'(30);
    trk_axi_ar.line  <= base + line_t'(5);
    refused_until_bresp(base + line_t'(NumWriteIds), trk_idx_t'(20), "write to a new line");
    for (int wait_cycle = 0; wait_cycle < 400 && reads_accepted == 0; wait_cycle++) begin
      @(posedge clk);
    end
    trk_axi_ar_valid <= 1'b0;
    if (reads_accepted != 1) begin
      $error("read of a written line: %0d accepted", reads_accepted);
      error_count++;
    end
    if (reads_blocked == 0) begin
      $error("read of a written line was not held");
      error_count++;
    end
    drain("pool full");

    b_hold        = 1'b1;
    directed_mode = 1'b1;
    for (int index = 0; index < 4; index++) begin
      enter_write(base + line_t'(7), trk_idx_t'(index), 1'b0, "write to one line");
    end
    refused_until_bresp(base + line_t'(7), trk_idx_t'(9), "fifth write to one line");
    directed_mode = 1'b0;
    drain("same line");
  endtask

  initial begin
    error_count      = 0;
    reads_accepted   = 0;
    directed_mode    = 1'b0;
    reset_last       = 1'b0;
    cycle            = 0;
    idle_cycles      = 0;
    write_serial     = 0;
    reads_done       = 0;
    writes_done      = 0;
    reads_blocked    = 0;
    ids_reused       = 0;
    pool_full_cycles = 0;
    traffic_on       = 1'b0;
    b_hold           = 1'b0;
    ar_percent       = 0;
    aw_percent       = 0;
    arready_percent  = 100;
    awready_percent  = 100;
    b_percent        = 30;
    for (int index = 0; index < HotLines; index++) begin
      hot_lines[index] = {$urandom, $urandom};
    end
    // Reset falls after time zero, so that every simulator sees its edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    directed_pool_full();
    directed_slot_writes();

    traffic_on = 1'b1;
    repeat (ResetCycle) @(posedge clk);

    // Reset in mid-traffic, then a read offered in the first cycle after it
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    clear_model();
    directed_mode = 1'b1;
    #1 rst_n = 1'b1;
    trk_axi_ar_valid <= 1'b1;
    trk_axi_ar.trk   <= trk_idx_t'(3);
    trk_axi_ar.line  <= hot_lines[0];
    @(posedge clk);
    if (axi_trk_ar_ready !== 1'b0) begin
      $error("read accepted in the first cycle after reset");
      error_count++;
    end
    directed_mode = 1'b0;

    repeat (RandomCycles - ResetCycle) @(posedge clk);
    drain("random");

    $display("reads %0d, writes %0d, reads held %0d cycles, IDs reused %0d, refused writes %0d",
             reads_done, writes_done, reads_blocked, ids_reused, pool_full_cycles);
    if (reads_done < 1000 || writes_done < 1000 || ids_reused < 50 || reads_blocked == 0) begin
      $error("traffic too thin to cover the cases");
      error_count++;
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
