// ============================================================================
// mhn_tests_errors.svh  Field checks, memory errors, reset and offline cores
// ============================================================================

// ----------------------------------------------------------------------------
// Every intake field check, its error Comp and its log
// ----------------------------------------------------------------------------

class test_field_err extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  // Sends one failing request from core 30 to slice 0 and checks the logs
  int only_kind = -1;

  task one_case(int kind, req_flit_t flit, bit from_core);
    mhn_core_req handle;
    bit [31:0] info;
    if (only_kind >= 0 && kind != only_kind) return;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    if (from_core) begin
      handle = env.cores[30].issue_raw(flit);
      env.wait_done(handle);
      if (handle.err != ERR_NDERR) begin
        mhn_log::error($sformatf(
                       "field check %0d: Comp err %s, expected NDERR", kind, handle.err.name()));
      end
      flit.src_id = node_id_t'(30);
    end else begin
      env.xbar.send_req(flit);
      env.wait_cycles(200);
    end
    env.wait_quiet();

    expect_reg(0, REG_REQERR_SEEN, 32'h7f, 32'(1 << kind), $sformatf("check %0d seen", kind));
    read_reg(0, REG_REQERR_INFO, info);
    if (!info[31] || info[2:0] != 3'(kind) || info[20:16] != flit.opcode ||
        info[14:8] != flit.src_id) begin
      mhn_log::error($sformatf("field check %0d: REQERR_INFO %08h", kind, info));
    end
    expect_reg(0, REG_REQERR_ADDR_LO, '1, flit.addr[31:0], "REQERR_ADDR_LO");
    expect_reg(0, REG_REQERR_ADDR_HI, 32'hffff, 32'(flit.addr[47:32]), "REQERR_ADDR_HI");
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_REQ_ERR), 32'(1 << IRQ_REQ_ERR), "REQ_ERR");
    if (env.vifs[0].irq_err !== 1'b1) mhn_log::error("irq_err low with REQ_ERR enabled and set");

    // Clearing every seen bit clears the log
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_REQ_ERR));
    expect_reg(0, REG_REQERR_INFO, 32'h8000_0000, 32'h0, "REQERR_INFO after clear");
    env.wait_cycles(2);
    if (env.vifs[0].irq_err !== 1'b0) mhn_log::error("irq_err high after IRQ_STATUS clear");
  endtask

  task run();
    req_flit_t flit;
    line_addr_t line;
    line_addr_t other;
    bit [31:0] count;
    rsp_flit_t stray_rsp;
    dat_flit_t stray_dat;
    bit [31:0] accepted_before;
    void'($value$plusargs("field_kind=%d", only_kind));
    boot();
    write_reg(0, REG_IRQ_ENABLE, 32'h3f);
    line  = fresh_line(0);
    other = fresh_line(1);
    read_reg(0, REG_CNT_REQ, accepted_before);

    // Opcode
    flit        = '0;
    flit.opcode = req_op_e'(5'h1f);
    flit.addr   = mhn_addr::pa_of(line);
    one_case(FIELD_OPCODE, flit, 1'b1);

    // Source
    flit        = '0;
    flit.src_id = node_id_t'(80);
    flit.txn_id = 8'h11;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(line);
    one_case(FIELD_SOURCE, flit, 1'b0);

    // Class: an I/O opcode from a core
    flit        = '0;
    flit.opcode = REQ_READ_ONCE;
    flit.addr   = mhn_addr::pa_of(line);
    one_case(FIELD_CLASS, flit, 1'b1);

    // Address owned by the other slice
    flit        = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(other);
    one_case(FIELD_ADDRESS, flit, 1'b1);

    // Atomic size
    flit        = '0;
    flit.opcode = REQ_ATOMIC_STORE;
    flit.addr   = mhn_addr::pa_of(line);
    flit.size   = 3'd5;
    one_case(FIELD_ATOMIC, flit, 1'b1);

    // Credit never granted
    flit          = '0;
    flit.opcode   = REQ_READ_SHARED;
    flit.addr     = mhn_addr::pa_of(line);
    flit.credited = 1'b1;
    if (only_kind < 0 || only_kind == FIELD_CREDIT) env.rule_check.allowed_violations++;
    one_case(FIELD_CREDIT, flit, 1'b1);

    // Offline core
    write_reg(0, REG_OFFLINE_LO, 32'(1 << 30));
    env.model.set_offline(0, 30, 1'b1);
    flit        = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(line);
    one_case(FIELD_OFFLINE, flit, 1'b1);
    write_reg(0, REG_OFFLINE_LO, 32'h0);
    env.model.set_offline(0, 30, 1'b0);

    // Refused requests are not counted
    expect_reg(0, REG_CNT_REQ, '1, accepted_before, "CNT_REQ after refused requests");

    // Unexpected CompAck and CopyBackWrData
    stray_rsp        = '0;
    stray_rsp.tgt_id = node_id_t'(HOME_NODE_BASE);
    stray_rsp.src_id = node_id_t'(12);
    stray_rsp.txn_id = 8'h5a;
    stray_rsp.opcode = RSP_COMP_ACK;
    stray_rsp.dbid   = 8'd5;
    env.xbar.inject_rsp(0, stray_rsp);
    env.wait_cycles(50);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'd1, "UNEXP_COUNT after a stray CompAck");
    expect_reg(0, REG_UNEXP_INFO, 32'hcf00_7f00, {
               1'b1, 1'b0, 2'b00, 4'(RSP_COMP_ACK), 8'h00, 1'b0, 7'd12, 8'h00},
               "UNEXP_INFO of a stray CompAck");
    expect_reg(0, REG_UNEXP_INFO, 32'h00ff_0000, 32'h005a_0000, "UNEXP_INFO TxnID");
    stray_dat        = '0;
    stray_dat.tgt_id = node_id_t'(HOME_NODE_BASE);
    stray_dat.src_id = node_id_t'(13);
    stray_dat.opcode = DAT_COPY_BACK_WR_DATA;
    stray_dat.dbid   = 8'd7;
    stray_dat.be     = '1;
    env.xbar.inject_dat(0, stray_dat);
    env.wait_cycles(50);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'd2, "UNEXP_COUNT after a stray CopyBackWrData");
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP), 32'(1 << IRQ_UNEXP), "UNEXP");
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    expect_reg(0, REG_UNEXP_INFO, 32'h8000_0000, 32'h0, "UNEXP_INFO after clear");

    // Normal traffic still works
    read_shared(30, line);
    checkpoint();
    env.finish($sformatf(
               "field checks 7, error Comps %0d, unexpected flits 2", env.model.field_errors));
  endtask
endclass

// ----------------------------------------------------------------------------
// SLVERR and DECERR on reads and writes
// ----------------------------------------------------------------------------

class test_axi_err extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task check_write_log(int slice, line_addr_t line, bit [1:0] bresp);
    bit [31:0] high;
    bit [31:0] low;
    read_reg(slice, REG_WERR_ADDR_HI, high);
    read_reg(slice, REG_WERR_ADDR_LO, low);
    if (!high[31] || high[17:16] != bresp || high[15:0] != mhn_addr::pa_of(
            line
        ) >> 32 || low != mhn_addr::pa_of(
            line
        ) & 48'hffff_ffff) begin
      mhn_log::error($sformatf(
                     "slice %0d: WERR_ADDR %08h_%08h for %s BRESP %0d",
                     slice,
                     high,
                     low,
                     mhn_addr::str(
                         line
                     ),
                     bresp
                     ));
    end
    expect_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_MEM_WERR), 32'(1 << IRQ_MEM_WERR), "MEM_WERR");
    if (env.vifs[slice].irq_err !== 1'b1) begin
      mhn_log::error($sformatf("slice %0d: irq_err low after a memory write error", slice));
    end
    write_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_MEM_WERR));
    expect_reg(slice, REG_WERR_ADDR_HI, 32'h8000_0000, 32'h0, "WERR valid after clear");
  endtask

  task run();
    line_addr_t  slverr_read;
    line_addr_t  decerr_read;
    line_addr_t  slverr_write;
    line_addr_t  decerr_write;
    mhn_core_req handle;
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) write_reg(slice, REG_IRQ_ENABLE, 32'h3f);

    // Reads: the data error reaches the requester in CompData
    slverr_read = fresh_line(0);
    decerr_read = fresh_line(1);
    env.mems[0].read_error[slverr_read] = AXI_RESP_SLVERR;
    env.mems[1].read_error[decerr_read] = AXI_RESP_DECERR;
    env.model.read_error[slverr_read] = AXI_RESP_SLVERR;
    env.model.read_error[decerr_read] = AXI_RESP_DECERR;
    request(5, REQ_READ_SHARED, slverr_read, handle);
    if (handle.err != ERR_DERR) mhn_log::error($sformatf("SLVERR read gave %s", handle.err.name()));
    request(6, REQ_READ_UNIQUE, decerr_read, handle);
    if (handle.err != ERR_NDERR)
      mhn_log::error($sformatf("DECERR read gave %s", handle.err.name()));

    // Writes with no requester waiting are logged
    slverr_write = fresh_line(0);
    make_owned(7, slverr_write, 1'b1);
    env.mems[0].write_error[slverr_write] = AXI_RESP_SLVERR;
    env.sb.lost_lines[slverr_write] = 1'b1;
    request(7, REQ_WRITE_BACK_FULL, slverr_write, handle);
    env.wait_quiet();
    check_write_log(0, slverr_write, AXI_RESP_SLVERR);

    decerr_write = fresh_line(1);
    make_owned(8, decerr_write, 1'b1);
    env.mems[1].write_error[decerr_write] = AXI_RESP_DECERR;
    env.sb.lost_lines[decerr_write] = 1'b1;
    request(9, REQ_READ_SHARED, decerr_write, handle);
    env.wait_quiet();
    check_write_log(1, decerr_write, AXI_RESP_DECERR);

    checkpoint();
    env.finish($sformatf(
               "memory read errors %0d, write errors %0d/%0d",
               env.mems[0].read_errors + env.mems[1].read_errors,
               env.mems[0].write_errors,
               env.mems[1].write_errors
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Reset in mid-traffic, then an APB access in the first cycle after reset
// ----------------------------------------------------------------------------

class test_reset_mid extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  // The logic leaves reset at the second rising edge after the release, so the
  // setup phase is placed in the first cycle after that edge
  task first_access(int slice);
    bit [31:0] value;
    @(negedge env.vifs[slice].clk);
    read_reg(slice, REG_ID, value);
    if (value != ID_VALUE) begin
      mhn_log::error($sformatf("slice %0d: ID %08h in the first cycle after reset", slice, value));
    end
  endtask

  task run();
    bit [31:0] status;
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    for (int round = 0; round < 2; round++) begin
      env.start_random(env.cfg.requests_per_core);
      env.wait_cycles(1500 + round * 700);
      env.reset();
      fork
        first_access(0);
        first_access(1);
      join
      read_reg(0, REG_STATUS, status);
      if (status[0]) mhn_log::error("SCRUB_DONE set right after reset");
      env.wait_scrub();
      expect_reg(0, REG_STATUS, 32'h1, 32'h1, "SCRUB_DONE after the scrub");
    end
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    env.start_random(env.cfg.requests_per_core / 2);
    env.wait_quiet();
    checkpoint();
    env.finish($sformatf(
               "two resets in traffic, REQ open %0d cycles after the last release",
               env.req_open_cycle[0] - env.reset_release_cycle
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// R10: a core with owed credits goes offline
// ----------------------------------------------------------------------------

class test_r10_offline_credit extends mhn_test;
  localparam int Victim = 12;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req        handles  [$];
    mhn_core_req        abandoned[$];
    bit          [31:0] status;
    int                 waited;
    boot();

    // Trackers fill with held reads, so every request of core 12 is retried
    env.mems[0].hold_reads = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (core == Victim) continue;
        handles.push_back(env.cores[core].queue_request(REQ_READ_SHARED, fresh_line(0)));
      end
    end
    env.wait_cycles(800);
    for (int index = 0; index < 3; index++) begin
      abandoned.push_back(env.cores[Victim].queue_request(REQ_READ_SHARED, fresh_line(0)));
    end
    env.wait_cycles(800);
    if (env.cores[Victim].retry_acks != 3) begin
      mhn_log::error($sformatf("core 12 got %0d RetryAcks, expected 3", env.cores[Victim].retry_acks
                     ));
    end

    // Software marks the core offline and purges it
    env.cores[Victim].go_offline();
    env.rule_check.offline[Victim] = 1'b1;
    env.model.set_offline(0, Victim, 1'b1);
    write_reg(0, REG_OFFLINE_LO, 32'(1 << Victim));
    write_reg(0, REG_PURGE_TARGET, Victim);
    write_reg(0, REG_CTRL, 32'h3);
    env.mems[0].hold_reads = 1'b0;
    waited = 0;
    do begin
      read_reg(0, REG_STATUS, status);
      waited++;
    end while (status[1] && waited < 2000);
    if (status[1]) mhn_log::error("purge still busy after 2000 status reads");
    env.model.apply_purge(0, Victim);
    foreach (handles[index]) env.wait_done(handles[index], 40000);

    // Full traffic: leaked reservations would retry everything forever
    env.build_pool(4, 8);
    env.start_random(30);
    env.cores[Victim].random_on     = 1'b0;
    env.cores[Victim].requests_left = 0;
    env.wait_quiet();
    checkpoint();
    env.finish($sformatf(
               "offline core %0d with 3 owed credits, RetryAck %0d, CreditGrant %0d",
               Victim,
               env.retry_acks[0],
               env.credit_grants[0]
               ));
  endtask
endclass
