// ============================================================================
// mhn_tests_spec_err.svh  Errors, registers and reset against the spec
// ============================================================================

localparam int UnusedDbid = 100;

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

class mhn_spec_err_test extends mhn_ecc_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  function rsp_flit_t stray_rsp(int slice, rsp_op_e opcode, int source, int txn, int dbid);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE + slice);
    flit.src_id = node_id_t'(source);
    flit.txn_id = txn_id_t'(txn);
    flit.opcode = opcode;
    flit.dbid   = dbid_t'(dbid);
    return flit;
  endfunction

  function dat_flit_t stray_dat(int slice, dat_op_e opcode, int source, int txn, int dbid,
                                bit data_id);
    dat_flit_t flit;
    flit         = '0;
    flit.tgt_id  = node_id_t'(HOME_NODE_BASE + slice);
    flit.src_id  = node_id_t'(source);
    flit.txn_id  = txn_id_t'(txn);
    flit.opcode  = opcode;
    flit.dbid    = dbid_t'(dbid);
    flit.data_id = data_id;
    flit.be      = '1;
    return flit;
  endfunction

  // A read whose irq_err is sampled at the same clock edge as PRDATA
  task read_with_irq(int slice, bit [11:0] addr, output bit [31:0] value, output bit irq);
    virtual mhn_port_if vif;
    vif = env.vifs[slice];
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = addr;
    vif.pwdata  = '0;
    vif.pstrb   = 4'h0;
    vif.pprot   = 3'b000;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    if (!vif.pready) mhn_log::error($sformatf("apb %0d: wait state on read of %h", slice, addr));
    value = vif.prdata;
    irq   = vif.irq_err;
    @(negedge vif.clk);
    env.apbs[slice].idle();
  endtask

  // Holds memory reads of slice 0 until every tracker is busy and a RetryAck
  // has been sent, with the reads in the handles
  task fill_trackers(int first_core, ref mhn_core_req handles[$]);
    int unsigned start;
    int unsigned retries_before;
    retries_before = env.retry_acks[0];
    env.mems[0].hold_reads = 1'b1;
    for (int index = 0; index < NUM_TRK + 1; index++) begin
      handles.push_back(env.cores[(first_core + index) % 40].queue_request(
                        REQ_READ_SHARED, fresh_line(0)));
    end
    start = mhn_log::cycle;
    while (env.retry_acks[0] == retries_before) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 5000) mhn_log::fatal("no RetryAck with every tracker held");
    end
  endtask

  task wait_handles(mhn_core_req handles[$]);
    foreach (handles[index]) env.wait_done(handles[index], 40000);
  endtask

  // Every tracker of slice 0 can still be taken: a reservation that a
  // refused request kept would leave TRK_HWM one short
  task expect_all_trackers(string when);
    mhn_core_req handles[$];
    env.wait_quiet();
    write_reg(0, REG_TRK_HWM, 32'h0);
    fill_trackers(0, handles);
    env.wait_cycles(100);
    expect_reg(0, REG_TRK_HWM, '1, NUM_TRK, {"TRK_HWM with every tracker held ", when});
    env.mems[0].hold_reads = 1'b0;
    wait_handles(handles);
    env.wait_quiet();
  endtask

endclass

// ----------------------------------------------------------------------------
// AXI attributes, EXOKAY and B responses for no outstanding write
// ----------------------------------------------------------------------------

class test_spec_axi_resp extends mhn_spec_err_test;
  int unsigned attribute_checks;
  bit          stop_monitor;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // {awlock, awcache, awprot, awqos, arlock, arcache, arprot, arqos}
  localparam bit [23:0] Attributes = {1'b0, 4'b0011, 3'b000, 4'h0, 1'b0, 4'b0011, 3'b000, 4'h0};

  task monitor();
    while (!stop_monitor) begin
      @(negedge env.vifs[0].clk);
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        bit [23:0] seen;
        if (env.vifs[slice].rst_n !== 1'b1) continue;
        seen = dir_access.axi_attributes(slice);
        attribute_checks++;
        if (seen !== Attributes) begin
          mhn_log::error($sformatf(
                         "slice %0d: AXI lock, cache, prot and qos %06h, expected %06h",
                         slice,
                         seen,
                         Attributes
                         ));
          stop_monitor = 1'b1;
        end
      end
    end
  endtask

  task expect_no_write_error(int slice, string when);
    expect_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_MEM_WERR), 32'h0, {"MEM_WERR ", when});
    expect_reg(slice, REG_WERR_ADDR_HI, 32'h8000_0000, 32'h0, {"WERR_ADDR_HI valid ", when});
  endtask

  task stray_b_responses();
    int ids[$];
    ids = '{3, 9};
    foreach (ids[index]) env.mems[index].inject_bresp(ids[index], AXI_RESP_SLVERR);
    env.wait_cycles(40);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      if (env.mems[slice].bresps.size() != 0) begin
        mhn_log::error($sformatf("slice %0d: stray B response not taken", slice));
      end
      expect_no_write_error(slice, "after a B response with no write outstanding");
    end
    env.build_pool(2, 6);
    env.start_random(3);
    for (int round = 0; round < 6; round++) begin
      env.wait_cycles(150);
      env.mems[round % 2].inject_bresp(16 + round * 7, round % 2 ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
    end
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      expect_no_write_error(slice, "after B responses outside the write IDs");
    end
  endtask

  task run();
    line_addr_t  read_line;
    line_addr_t  writeback_line;
    line_addr_t  io_line;
    line_addr_t  after_line;
    mhn_core_req handle;
    mhn_io_req   io_handle;
    boot();
    fork
      monitor();
    join_none

    // EXOKAY on a read is OKAY: the data is valid and checked
    read_line = fresh_line(0);
    env.mems[0].read_error[read_line] = AXI_RESP_EXOKAY;
    request(3, REQ_READ_SHARED, read_line, handle);
    if (handle.err != ERR_OK) mhn_log::error($sformatf("EXOKAY read gave %s", handle.err.name()));

    // EXOKAY on a write: no log, no error, memory holds the line
    writeback_line = fresh_line(1);
    make_owned(4, writeback_line, 1'b1);
    env.mems[1].write_error[writeback_line] = AXI_RESP_EXOKAY;
    request(4, REQ_WRITE_BACK_FULL, writeback_line, handle);
    env.wait_quiet();
    expect_no_write_error(1, "after an EXOKAY writeback");
    read_shared(5, writeback_line);

    io_line = fresh_line(0);
    env.mems[0].write_error[io_line] = AXI_RESP_EXOKAY;
    io_request(2, REQ_WRITE_UNIQUE_FULL, io_line, io_handle);
    if (io_handle.err != ERR_OK) begin
      mhn_log::error($sformatf("WriteUniqueFull with EXOKAY gave %s", io_handle.err.name()));
    end
    env.wait_quiet();
    expect_no_write_error(0, "after an EXOKAY WriteUniqueFull");

    // B responses whose ID has no write outstanding, SLVERR among them, are
    // ignored: idle, an ID of the write range, and IDs outside it under
    // traffic. The bound AXI checker rejects such a response, so this part
    // runs alone.
    if ($test$plusargs("stray_b")) stray_b_responses();

    // A write after the strays completes as usual
    after_line = fresh_line(0);
    make_owned(6, after_line, 1'b1);
    request(6, REQ_WRITE_BACK_FULL, after_line, handle);
    read_shared(7, after_line);
    stop_monitor = 1'b1;
    checkpoint();
    if (attribute_checks == 0) mhn_log::error("AXI attributes never sampled");
    env.finish($sformatf(
               "EXOKAY read and writes, %0d stray B responses, %0d attribute samples",
               env.mems[0].stray_bresps + env.mems[1].stray_bresps,
               attribute_checks
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// RRESP per beat: streamed flits and buffered data, and reads served by a snoop
// ----------------------------------------------------------------------------

class test_spec_read_beat_err extends mhn_spec_err_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  static function resp_err_e worse_of(bit [3:0] beats);
    resp_err_e first;
    resp_err_e second;
    first  = mhn_model::map_resp(beats[1:0]);
    second = mhn_model::map_resp(beats[3:2]);
    return mhn_model::severity(second) > mhn_model::severity(first) ? second : first;
  endfunction

  function void set_beats(int slice, line_addr_t line, bit [3:0] beats);
    env.mems[slice].read_beat_error[line] = beats;
    env.model.read_beat_error[line] = beats;
  endfunction

  // Both flits of a read as the slice sent them, in arrival order
  function void flit_errors(int core, int txn, output resp_err_e errors[$]);
    errors.delete();
    if (!env.model.by_key.exists(mhn_model::key_of(core, txn))) return;
    errors = env.model.by_key[mhn_model::key_of(core, txn)].beat_err;
  endfunction

  task run();
    bit          [3:0] patterns[$];
    mhn_core_req       handle;
    mhn_core_req       held;
    mhn_io_req         io_handle;
    resp_err_e         errors  [$];
    line_addr_t        line;
    int                reads_before;
    boot();
    patterns = '{
        {AXI_RESP_OKAY, AXI_RESP_SLVERR},
        {AXI_RESP_DECERR, AXI_RESP_OKAY},
        {AXI_RESP_SLVERR, AXI_RESP_DECERR},
        {AXI_RESP_EXOKAY, AXI_RESP_SLVERR}
    };

    foreach (patterns[index]) begin
      // Streamed from R: the model takes either reading, kept for both flits
      line = fresh_line(index % 2);
      set_beats(index % 2, line, patterns[index]);
      request(10, REQ_READ_SHARED, line, handle);
      if (mhn_model::severity(handle.err) == 0) begin
        mhn_log::error($sformatf("pattern %04b: read ended with no error", patterns[index]));
      end

      // Buffered behind held snoop responses: both flits carry the worse error
      line = fresh_line(0);
      make_shared(line, '{12, 13});
      set_beats(0, line, patterns[index]);
      env.cores[12].hold_snoops(line);
      held = env.cores[11].queue_request(REQ_READ_UNIQUE, line);
      reads_before = env.mems[0].r_beats_taken;
      while (env.cores[12].snoops_waiting(line) == 0 || env.mems[0].r_beats_taken < reads_before + 2)
        env.wait_cycles(1);
      env.wait_cycles(20);
      env.cores[12].release_snoops(line);
      env.wait_done(held);
      flit_errors(11, held.txn, errors);
      if (errors.size() != 2 || errors[0] != worse_of(patterns[index]) ||
          errors[1] != worse_of(patterns[index])) begin
        mhn_log::error($sformatf(
                       "pattern %04b: buffered CompData flits carry %p, expected %s in both",
                       patterns[index],
                       errors,
                       worse_of(
                           patterns[index]
                       ).name()
                       ));
      end
    end

    // CleanUnique served as ReadUnique (a COARSE entry never lists its
    // requester), and ReadOnce, with whole-line errors
    line = fresh_line(0);
    make_shared(line, '{14, 20, 24, 28});
    env.mems[0].read_error[line] = AXI_RESP_SLVERR;
    env.model.read_error[line] = AXI_RESP_SLVERR;
    request(14, REQ_CLEAN_UNIQUE, line, handle);
    if (handle.err != ERR_DERR) begin
      mhn_log::error($sformatf("CleanUnique read as ReadUnique with SLVERR gave %s", handle.err.name()));
    end
    line = fresh_line(1);
    env.mems[1].read_error[line] = AXI_RESP_DECERR;
    env.model.read_error[line] = AXI_RESP_DECERR;
    io_request(2, REQ_READ_ONCE, line, io_handle);
    if (io_handle.err != ERR_NDERR) begin
      mhn_log::error($sformatf("ReadOnce with DECERR gave %s", io_handle.err.name()));
    end

    // Memory would fail these lines, but the owner's data serves them
    line = fresh_line(0);
    make_owned(15, line, 1'b1);
    env.mems[0].read_error[line] = AXI_RESP_SLVERR;
    request(16, REQ_READ_SHARED, line, handle);
    if (handle.err != ERR_OK) mhn_log::error("forwarded ReadShared took the memory error");
    line = fresh_line(1);
    make_owned(17, line, 1'b1);
    env.mems[1].read_error[line] = AXI_RESP_DECERR;
    io_request(3, REQ_READ_ONCE, line, io_handle);
    if (io_handle.err != ERR_OK) mhn_log::error("ReadOnce served by SnpOnce took the memory error");

    // An owner that dropped its copy answers SnpResp, so memory's error is seen
    line = fresh_line(0);
    make_owned(18, line, 1'b0);
    env.cores[18].silent_drop(line);
    env.mems[0].read_error[line] = AXI_RESP_DECERR;
    env.model.read_error[line] = AXI_RESP_DECERR;
    request(19, REQ_READ_SHARED, line, handle);
    if (handle.err != ERR_NDERR) begin
      mhn_log::error($sformatf("ReadShared after the owner's drop gave %s", handle.err.name()));
    end

    checkpoint();
    env.finish($sformatf(
               "%0d beat patterns streamed and buffered, memory read errors %0d",
               patterns.size(),
               env.mems[0].read_errors + env.mems[1].read_errors
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Field-check priority, and a credited request refused after its grant
// ----------------------------------------------------------------------------

class test_spec_field_credit extends mhn_spec_err_test;
  localparam int Offline = 41;
  localparam int Raw = 42;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // One refused request, then the kind that the registers logged
  task refused_as(int kind, req_flit_t flit, int core, string what);
    bit [31:0] info;
    int        source;
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    if (core >= 0) begin
      mhn_core_req handle;
      handle = env.cores[core].issue_raw(flit);
      env.wait_done(handle);
      if (handle.err != ERR_NDERR) mhn_log::error($sformatf("%s: Comp err %s", what, handle.err.name()));
      source = core;
    end else begin
      env.xbar.send_req(flit);
      env.wait_cycles(100);
      source = int'(flit.src_id);
    end
    env.wait_quiet();
    expect_reg(0, REG_REQERR_SEEN, '1, 32'(1 << kind), {"REQERR_SEEN ", what});
    read_reg(0, REG_REQERR_INFO, info);
    if (info != (32'h8000_0000 | (32'(flit.opcode) << 16) | (32'(source) << 8) | 32'(kind))) begin
      mhn_log::error($sformatf("%s: REQERR_INFO %08h, kind %0d expected", what, info, kind));
    end
  endtask

  task priorities();
    req_flit_t  flit;
    line_addr_t line;
    line_addr_t other;
    line  = fresh_line(0);
    other = fresh_line(1);

    flit        = '0;
    flit.src_id = node_id_t'(80);
    flit.txn_id = 8'h21;
    flit.opcode = req_op_e'(5'h1f);
    flit.addr   = mhn_addr::pa_of(other);
    refused_as(FIELD_OPCODE, flit, -1, "opcode and source");

    flit        = '0;
    flit.src_id = node_id_t'(90);
    flit.txn_id = 8'h22;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(other);
    refused_as(FIELD_SOURCE, flit, -1, "source and address");

    write_reg(0, REG_OFFLINE_HI, 32'(1 << (Offline - 32)));
    env.model.set_offline(0, Offline, 1'b1);
    flit        = '0;
    flit.opcode = REQ_READ_ONCE;
    flit.addr   = mhn_addr::pa_of(other);
    refused_as(FIELD_CLASS, flit, Offline, "class, offline and address");
    flit        = '0;
    flit.opcode = REQ_READ_UNIQUE;
    flit.addr   = mhn_addr::pa_of(other);
    refused_as(FIELD_OFFLINE, flit, Offline, "offline and address");
    flit          = '0;
    flit.opcode   = REQ_ATOMIC_STORE;
    flit.addr     = mhn_addr::pa_of(line) | 48'h3;
    flit.size     = 3'd2;
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    refused_as(FIELD_OFFLINE, flit, Offline, "offline, atomic and credit");
    write_reg(0, REG_OFFLINE_HI, 32'h0);
    env.model.set_offline(0, Offline, 1'b0);

    flit        = '0;
    flit.opcode = REQ_ATOMIC_LOAD;
    flit.addr   = mhn_addr::pa_of(other);
    flit.size   = 3'd5;
    refused_as(FIELD_ADDRESS, flit, Raw, "address and atomic");

    flit          = '0;
    flit.opcode   = REQ_ATOMIC_SWAP;
    flit.addr     = mhn_addr::pa_of(line) | 48'h4;
    flit.size     = 3'd3;
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    refused_as(FIELD_ATOMIC, flit, Raw, "atomic and credit");
  endtask

  // An I/O atomic retried while every tracker is held gets its credit, but
  // the resent request fails the atomic check
  task refused_after_grant();
    mhn_core_req handles[$];
    mhn_io_req   atomic;
    mhn_core_req other;
    amo_desc_t   amo;
    bit [31:0]   info;
    int unsigned start;
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    fill_trackers(0, handles);
    amo.opcode  = REQ_ATOMIC_STORE;
    amo.amo_op  = AMO_ADD;
    amo.size    = 2;
    amo.offset  = 8;
    amo.operand = 128'h5;
    amo.swap    = '0;
    atomic = env.ios[1].queue_atomic(amo, fresh_line(0));
    other  = env.cores[50].queue_request(REQ_READ_SHARED, fresh_line(0));
    start  = mhn_log::cycle;
    while (env.ios[1].retry_queue[0].size() == 0 || !other.retried) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 4000) mhn_log::fatal("atomic and read not retried");
    end
    env.ios[1].retry_queue[0][0].amo.size = 5;
    env.mems[0].hold_reads = 1'b0;
    env.wait_io_done(atomic);
    if (atomic.err != ERR_NDERR) begin
      mhn_log::error($sformatf("credited atomic with size 5 gave %s", atomic.err.name()));
    end
    if (!atomic.credited) mhn_log::error("the refused atomic was not sent with a credit");
    env.wait_done(other);
    wait_handles(handles);
    env.wait_quiet();
    expect_reg(0, REG_REQERR_SEEN, '1, 32'(1 << FIELD_ATOMIC), "REQERR_SEEN after the granted atomic");
    read_reg(0, REG_REQERR_INFO, info);
    if (info[2:0] != 3'(FIELD_ATOMIC) || info[14:8] != 7'(NUM_CORES + 1)) begin
      mhn_log::error($sformatf("REQERR_INFO %08h after the granted atomic", info));
    end
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    expect_reg(0, REG_REQERR_INFO, '1, info & 32'h7fff_ffff,
               "REQERR_INFO fields kept after every REQERR_SEEN bit is cleared");
    expect_reg(0, REG_REQERR_ADDR_LO, 32'h3f, 32'd8, "REQERR_ADDR_LO offset kept after the clear");
    expect_all_trackers("after a credited request was refused");
  endtask

  task run();
    boot();
    priorities();
    refused_after_grant();
    read_shared(Raw, fresh_line(0));
    checkpoint();
    env.finish($sformatf("field-check pairs and a refused credited atomic, error Comps %0d",
                         env.model.field_errors));
  endtask
endclass

// ----------------------------------------------------------------------------
// A core with an owed credit goes offline and comes back with none
// ----------------------------------------------------------------------------

class test_spec_offline_return extends mhn_spec_err_test;
  localparam int Returning = 45;
  int unsigned grants_after;
  bit          watching;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task watch_grants();
    while (watching) begin
      @(negedge env.vifs[0].clk);
      if (env.vifs[0].rsp_out_valid && env.vifs[0].rsp_out_ready &&
          env.vifs[0].rsp_out_flit.opcode == RSP_CREDIT_GRANT &&
          env.vifs[0].rsp_out_flit.tgt_id == Returning) begin
        grants_after++;
      end
    end
  endtask

  task run();
    mhn_core_req handles[$];
    mhn_core_req abandoned;
    mhn_core_req handle;
    req_flit_t   flit;
    int unsigned start;
    boot();
    fill_trackers(0, handles);
    abandoned = env.cores[Returning].queue_request(REQ_READ_SHARED, fresh_line(0));
    start = mhn_log::cycle;
    while (!abandoned.retried) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 4000) mhn_log::fatal("core 45 not retried");
    end

    // Offline while owed: no grant after the write
    env.cores[Returning].go_offline();
    env.rule_check.offline[Returning] = 1'b1;
    env.model.set_offline(0, Returning, 1'b1);
    write_reg(0, REG_OFFLINE_HI, 32'(1 << (Returning - 32)));
    env.wait_cycles(64);
    watching = 1'b1;
    fork
      watch_grants();
    join_none
    env.mems[0].hold_reads = 1'b0;
    wait_handles(handles);
    env.wait_quiet();
    watching = 1'b0;
    if (grants_after != 0) begin
      mhn_log::error($sformatf("%0d CreditGrants to core %0d while offline", grants_after, Returning
                     ));
    end

    // Back online with no credit: a credited request is refused
    write_reg(0, REG_OFFLINE_HI, 32'h0);
    env.model.set_offline(0, Returning, 1'b0);
    env.rule_check.offline[Returning] = 1'b0;
    env.cores[Returning].offline = 1'b0;
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    flit          = '0;
    flit.tgt_id   = node_id_t'(HOME_NODE_BASE);
    flit.opcode   = REQ_READ_SHARED;
    flit.addr     = mhn_addr::pa_of(fresh_line(0));
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    handle = env.cores[Returning].issue_raw(flit);
    env.wait_done(handle);
    if (handle.err != ERR_NDERR) begin
      mhn_log::error($sformatf("credited request after coming back gave %s", handle.err.name()));
    end
    expect_reg(0, REG_REQERR_SEEN, '1, 32'(1 << FIELD_CREDIT), "REQERR_SEEN after coming back");
    read_shared(Returning, fresh_line(0));
    expect_all_trackers("after the offline core came back");
    checkpoint();
    env.finish($sformatf("core %0d offline with an owed credit and back", Returning));
  endtask
endclass

// ----------------------------------------------------------------------------
// Every kind of unexpected flit, and counter writes and reads at the event
// ----------------------------------------------------------------------------

class test_spec_unexp_kinds extends mhn_spec_err_test;
  int unsigned negedges;
  int unsigned rsp_handshake;
  int unsigned dat_handshake;
  int unsigned access_cycle;
  bit          access_write;
  bit          watching;
  int          expected;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Handshakes and APB access phases of slice 0, indexed by the cycle in
  // which they are presented
  task watch();
    while (watching) begin
      @(negedge env.vifs[0].clk);
      negedges++;
      if (env.vifs[0].rsp_in_valid && env.vifs[0].rsp_in_ready) rsp_handshake = negedges;
      if (env.vifs[0].dat_in_valid && env.vifs[0].dat_in_ready) dat_handshake = negedges;
      if (env.vifs[0].psel && env.vifs[0].penable && env.vifs[0].paddr == REG_UNEXP_COUNT) begin
        access_cycle = negedges;
        access_write = env.vifs[0].pwrite;
      end
    end
  endtask

  task expect_count(string what);
    env.wait_cycles(30);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'(expected), {"UNEXP_COUNT ", what});
  endtask

  task one_rsp(rsp_flit_t flit, string what);
    env.xbar.inject_rsp(0, flit);
    expected++;
    expect_count(what);
  endtask

  task one_dat(dat_flit_t flit, string what);
    env.xbar.inject_dat(0, flit);
    expected++;
    expect_count(what);
  endtask

  task kinds();
    mhn_core_req handle;
    mhn_io_req   io_handle;
    dat_flit_t   copy;
    line_addr_t  line;
    bit [31:0]   info;
    rsp_op_e     wrong_rsp[$];

    write_reg(0, REG_UNEXP_COUNT, 32'h0);
    write_reg(0, REG_IRQ_STATUS, 32'h3f);
    wrong_rsp = '{RSP_COMP, RSP_RETRY_ACK, RSP_COMP_DBID, RSP_DBID, RSP_CREDIT_GRANT};
    foreach (wrong_rsp[index]) begin
      one_rsp(stray_rsp(0, wrong_rsp[index], 20 + index, 8'h30 + index, 3),
              {"after ", wrong_rsp[index].name(), " on RSP in"});
    end
    expect_reg(0, REG_UNEXP_INFO, '1, 32'h8000_0000 | (32'(RSP_COMP) << 24) | (32'h30 << 16) |
               (32'd20 << 8), "UNEXP_INFO of the first wrong opcode");
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    one_dat(stray_dat(0, DAT_COMP_DATA, 21, 8'h41, 3, 1'b0), "after CompData on DAT in");
    expect_reg(0, REG_UNEXP_INFO, '1, 32'hc000_0000 | (32'(DAT_COMP_DATA) << 24) | (32'h41 << 16) |
               (32'd21 << 8), "UNEXP_INFO of CompData on DAT in");
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    expect_reg(0, REG_UNEXP_INFO, '1, 32'h4000_0000 | (32'(DAT_COMP_DATA) << 24) | (32'h41 << 16) |
               (32'd21 << 8), "UNEXP_INFO fields kept after the valid bit is cleared");

    // Answers for no snoop: a tracker, a back-invalidation slot
    one_rsp(stray_rsp(0, RSP_SNP_RESP, 22, 3, 0), "after SnpResp for an idle tracker");
    one_rsp(stray_rsp(0, RSP_SNP_RESP_FWDED, 23, SNP_TXN_BINV_BASE + 2, 0),
            "after SnpRespFwded for an idle slot");
    one_dat(stray_dat(0, DAT_SNP_RESP_DATA, 24, 5, 0, 1'b0),
            "after SnpRespData for an idle tracker");
    one_dat(stray_dat(0, DAT_NON_COPY_BACK_WR_DATA, 25, 9, UnusedDbid, 1'b1),
            "after NonCopyBackWrData for no buffer line");

    // A CompAck that names a tracker that waits for none
    one_rsp(stray_rsp(0, RSP_COMP_ACK, 26, 7, 2), "after CompAck for an idle tracker");

    // A second copy of a data flit of a write that is in flight or done
    line = fresh_line(0);
    io_handle = env.ios[4].queue_request(REQ_WRITE_UNIQUE_FULL, line);
    while (io_handle.dbid < 0) env.wait_cycles(1);
    copy = stray_dat(0, DAT_NON_COPY_BACK_WR_DATA, NUM_CORES + 4, io_handle.txn, io_handle.dbid,
                     1'b0);
    copy.data = io_handle.wr_data[255:0];
    env.xbar.inject_dat(0, copy);
    expected++;
    env.wait_io_done(io_handle);
    expect_count("after a second copy of a NonCopyBackWrData flit");
    line = fresh_line(0);
    make_owned(27, line, 1'b1);
    request(27, REQ_WRITE_BACK_FULL, line, handle);
    copy = stray_dat(0, DAT_COPY_BACK_WR_DATA, 27, handle.txn, handle.dbid, 1'b1);
    copy.resp = ST_UD;
    copy.data = handle.wb_data[511:256];
    env.xbar.inject_dat(0, copy);
    expected++;
    expect_count("after a second copy of a CopyBackWrData flit");
    read_shared(28, line);

    // A copy that reaches the buffer line while its memory write waits on a
    // stalled AXI write channel
    line = fresh_line(0);
    make_owned(26, line, 1'b1);
    env.wait_quiet();
    env.cfg.axi_stall_pct = 100;
    request(26, REQ_WRITE_BACK_FULL, line, handle);
    env.wait_cycles(40);
    if (env.mems[0].writes_of(line) != 0) mhn_log::error("writeback reached memory while stalled");
    copy = stray_dat(0, DAT_COPY_BACK_WR_DATA, 26, handle.txn, handle.dbid, 1'b0);
    copy.resp = ST_UD;
    copy.data = handle.wb_data[255:0];
    env.xbar.inject_dat(0, copy);
    expected++;
    env.wait_cycles(40);
    env.cfg.axi_stall_pct = 0;
    expect_count("after a copy of write data whose memory write is pending");
    read_shared(29, line);

    // The specification lists no case for a TxnID that names no tracker and
    // no slot. Such an answer matches nothing, so it is checked as unexpected.
    one_rsp(stray_rsp(0, RSP_SNP_RESP, 29, 200, 0), "after SnpResp for TxnID 200");
    one_dat(stray_dat(0, DAT_SNP_RESP_DATA, 29, 201, 0, 1'b0), "after SnpRespData for TxnID 201");
    read_reg(0, REG_UNEXP_INFO, info);
    if (!info[31]) mhn_log::error("UNEXP_INFO not valid after the strays");
  endtask

  // A write of UNEXP_COUNT swept across the cycle in which a stray flit is
  // found: an event in the cycle of the write is not counted
  task write_sweep(bit on_dat);
    int unsigned event_cycle;
    int          should;
    for (int delay = 0; delay < 6; delay++) begin
      write_reg(0, REG_UNEXP_COUNT, 32'h5);
      env.wait_cycles(5);
      fork
        write_reg(0, REG_UNEXP_COUNT, 32'h0);
        begin
          repeat (delay) @(negedge env.vifs[0].clk);
          if (on_dat) begin
            env.xbar.inject_dat(0, stray_dat(0, DAT_COPY_BACK_WR_DATA, 30, delay, UnusedDbid,
                                             1'b0));
          end
          else env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP, 30, delay, 0));
        end
      join
      env.wait_cycles(20);
      // A stray Comp and a stray DAT in flit are both found one cycle after
      // their handshake
      event_cycle = on_dat ? dat_handshake + 1 : rsp_handshake + 1;
      should = event_cycle > access_cycle ? 1 : 0;
      expect_reg(0, REG_UNEXP_COUNT, '1, 32'(should), $sformatf(
                 "%s stray found at cycle %0d, write at %0d", on_dat ? "DAT" : "RSP",
                 event_cycle, access_cycle));
    end
  endtask

  // Reads swept across the same cycle: the new count is read from the
  // cycle after the event on
  task read_sweep();
    bit [31:0] value;
    int unsigned event_cycle;
    for (int delay = 0; delay < 6; delay++) begin
      write_reg(0, REG_UNEXP_COUNT, 32'h0);
      env.wait_cycles(5);
      fork
        read_reg(0, REG_UNEXP_COUNT, value);
        begin
          repeat (delay) @(negedge env.vifs[0].clk);
          env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP, 31, delay, 0));
        end
      join
      env.wait_cycles(20);
      event_cycle = rsp_handshake + 1;
      if (access_cycle > event_cycle && value != 1) begin
        mhn_log::error($sformatf(
                       "UNEXP_COUNT read %0d in cycle %0d, after the event of cycle %0d",
                       value, access_cycle, event_cycle));
      end
      if (access_cycle <= event_cycle && value != 0) begin
        mhn_log::error($sformatf(
                       "UNEXP_COUNT read %0d in cycle %0d, at or before the event of cycle %0d",
                       value, access_cycle, event_cycle));
      end
    end
  endtask

  // A stray RSP in flit and a stray DAT in flit swept across each other:
  // each adds 1, and UNEXP_INFO logs the one found first, the RSP flit when
  // both are found in the same cycle
  task info_sweep();
    bit [31:0] info;
    int unsigned rsp_found;
    int unsigned dat_found;
    for (int delay = 0; delay < 5; delay++) begin
      write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
      write_reg(0, REG_UNEXP_COUNT, 32'h0);
      env.wait_cycles(5);
      @(negedge env.vifs[0].clk);
      if (delay < 2) env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP, 32, 8'h60 + delay, 0));
      else env.xbar.inject_dat(0, stray_dat(0, DAT_COPY_BACK_WR_DATA, 33, 8'h70 + delay,
                                            UnusedDbid, 1'b0));
      repeat (delay < 2 ? 2 - delay : delay - 2) @(negedge env.vifs[0].clk);
      if (delay < 2) env.xbar.inject_dat(0, stray_dat(0, DAT_COPY_BACK_WR_DATA, 33, 8'h70 + delay,
                                                      UnusedDbid, 1'b0));
      else env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP, 32, 8'h60 + delay, 0));
      env.wait_cycles(20);
      rsp_found = rsp_handshake + 1;
      dat_found = dat_handshake + 1;
      expect_reg(0, REG_UNEXP_COUNT, '1, 32'd2, $sformatf(
                 "after a stray RSP found at %0d and DAT at %0d", rsp_found, dat_found));
      read_reg(0, REG_UNEXP_INFO, info);
      if (info[30] != (dat_found < rsp_found)) begin
        mhn_log::error($sformatf(
                       "UNEXP_INFO %08h logs the %s flit, RSP found at %0d and DAT at %0d",
                       info, info[30] ? "DAT" : "RSP", rsp_found, dat_found));
      end
    end
  endtask

  task run();
    boot();
    no_backpressure();
    env.model.strays_expected = 1'b1;
    watching = 1'b1;
    fork
      watch();
    join_none
    kinds();
    if ($test$plusargs("sweep")) begin
      write_sweep(1'b0);
      write_sweep(1'b1);
      read_sweep();
      info_sweep();
    end
    watching = 1'b0;
    checkpoint();
    env.finish($sformatf("%0d unexpected flits of every kind, sweeps of writes and reads", expected));
  endtask
endclass

// ----------------------------------------------------------------------------
// Reset asserted between clock edges in mid-traffic, the first cycles after
// it, flits offered during the scrub, and traffic again
// ----------------------------------------------------------------------------

class test_spec_reset_async extends mhn_spec_err_test;
  function new(mhn_env env);
    super.new(env);
    env.cfg.cores_active = 60;
  endfunction

  function void outputs_low(string when);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      virtual mhn_port_if vif;
      vif = env.vifs[slice];
      if (vif.req_ready !== 1'b0 || vif.snp_valid !== 1'b0 || vif.rsp_in_ready !== 1'b0 ||
          vif.rsp_out_valid !== 1'b0 || vif.dat_in_ready !== 1'b0 || vif.dat_out_valid !== 1'b0 ||
          vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 || vif.bready !== 1'b0 ||
          vif.arvalid !== 1'b0 || vif.rready !== 1'b0 || vif.pready !== 1'b0 ||
          vif.irq_err !== 1'b0) begin
        mhn_log::error($sformatf(
                       "slice %0d: an output is not low %s: REQ %b SNP %b RSP in %b RSP out %b DAT in %b DAT out %b AW %b W %b B %b AR %b R %b PREADY %b irq %b",
                       slice, when, vif.req_ready, vif.snp_valid, vif.rsp_in_ready,
                       vif.rsp_out_valid, vif.dat_in_ready, vif.dat_out_valid, vif.awvalid,
                       vif.wvalid, vif.bready, vif.arvalid, vif.rready, vif.pready, vif.irq_err));
      end
    end
  endfunction

  // Registers away from reset, a log, an interrupt and a purge running
  task disturb();
    write_reg(0, REG_IRQ_ENABLE, 32'h3f);
    write_reg(1, REG_IRQ_ENABLE, 32'h3f);
    write_reg(0, REG_CTRL, 32'h0);
    write_reg(0, REG_PURGE_TARGET, 62);
    write_reg(0, REG_CTRL, 32'h2);
    env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP_ACK, 62, 1, UnusedDbid));
    env.xbar.inject_rsp(1, stray_rsp(1, RSP_COMP_ACK, 62, 1, UnusedDbid));
  endtask

  task run();
    bit [31:0] status;
    int        busy_outputs;
    bit        low_seen;
    realtime   low_time;
    realtime   edge_time;
    boot();
    env.build_pool(2, 6);
    env.start_random(8);
    disturb();
    busy_outputs = 0;
    while (busy_outputs < 20) begin
      @(negedge env.vifs[0].clk);
      if (env.vifs[0].irq_err && (env.vifs[0].rsp_in_ready || env.vifs[0].rready)) busy_outputs++;
    end

    // Assertion between edges takes effect at once: every output is low
    // before the next rising edge
    @(negedge env.vifs[0].clk);
    env.in_reset = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) env.vifs[slice].rst_n = 1'b0;
    env.clear();
    fork
      begin
        wait (!env.vifs[0].req_ready && !env.vifs[0].snp_valid && !env.vifs[0].rsp_in_ready &&
              !env.vifs[0].rsp_out_valid && !env.vifs[0].dat_in_ready &&
              !env.vifs[0].dat_out_valid && !env.vifs[0].awvalid && !env.vifs[0].wvalid &&
              !env.vifs[0].bready && !env.vifs[0].arvalid && !env.vifs[0].rready &&
              !env.vifs[0].pready && !env.vifs[0].irq_err && !env.vifs[1].req_ready &&
              !env.vifs[1].snp_valid && !env.vifs[1].rsp_in_ready &&
              !env.vifs[1].rsp_out_valid && !env.vifs[1].dat_in_ready &&
              !env.vifs[1].dat_out_valid && !env.vifs[1].awvalid && !env.vifs[1].wvalid &&
              !env.vifs[1].bready && !env.vifs[1].arvalid && !env.vifs[1].rready &&
              !env.vifs[1].pready && !env.vifs[1].irq_err);
        low_time = $realtime;
        low_seen = 1'b1;
      end
    join_none
    @(posedge env.vifs[0].clk);
    edge_time = $realtime;
    if (!low_seen || low_time >= edge_time) outputs_low("before the first edge after assertion");
    repeat (8) @(negedge env.vifs[0].clk);

    // Strays are offered from the release on, and taken from the second
    // cycle after reset
    for (int slice = 0; slice < TB_SLICES; slice++) env.vifs[slice].rst_n = 1'b1;
    env.in_reset            = 1'b0;
    env.reset_release_cycle = mhn_log::cycle;
    env.last_progress       = mhn_log::cycle;
    env.xbar.inject_rsp(0, stray_rsp(0, RSP_COMP_ACK, 61, 2, UnusedDbid));
    env.xbar.inject_dat(0, stray_dat(0, DAT_COPY_BACK_WR_DATA, 61, 3, UnusedDbid, 1'b0));
    @(negedge env.vifs[0].clk);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      if (env.vifs[slice].rsp_in_ready !== 1'b0 || env.vifs[slice].dat_in_ready !== 1'b0 ||
          env.vifs[slice].rready !== 1'b0) begin
        mhn_log::error($sformatf("slice %0d: RSP in, DAT in or R ready before reset ends", slice));
      end
    end
    @(negedge env.vifs[0].clk);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      if (env.vifs[slice].rsp_in_ready !== 1'b0 || env.vifs[slice].dat_in_ready !== 1'b0 ||
          env.vifs[slice].rready !== 1'b0) begin
        mhn_log::error($sformatf(
                       "slice %0d: RSP in, DAT in or R ready in the first cycle after reset", slice));
      end
    end
    @(negedge env.vifs[0].clk);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      if (env.vifs[slice].rsp_in_ready !== 1'b1 || env.vifs[slice].dat_in_ready !== 1'b1) begin
        mhn_log::error($sformatf(
                       "slice %0d: RSP in or DAT in not ready in the second cycle after reset",
                       slice));
      end
    end

    // During the scrub: the registers are back at reset, the strays were
    // dropped as unexpected, and a purge start is refused
    env.wait_cycles(20);
    read_reg(0, REG_STATUS, status);
    if (status != 0) mhn_log::error($sformatf("STATUS %08h during the scrub", status));
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'd2, "UNEXP_COUNT of strays offered at the release");
    expect_reg(0, REG_IRQ_STATUS, '1, 32'(1 << IRQ_UNEXP), "IRQ_STATUS after the strays");
    expect_reg(0, REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE after reset");
    expect_reg(0, REG_CTRL, '1, 32'h1, "CTRL after reset");
    expect_reg(0, REG_PURGE_TARGET, '1, 32'h0, "PURGE_TARGET after reset");
    expect_reg(1, REG_UNEXP_COUNT, '1, 32'd0, "UNEXP_COUNT of slice 1 after reset");
    write_reg(0, REG_CTRL, 32'h3);
    read_reg(0, REG_STATUS, status);
    if (status[0]) begin
      mhn_log::error("scrub done before the purge start that should meet it");
    end else begin
      expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_PURGE_REFUSED), 32'(1 << IRQ_PURGE_REFUSED),
                 "PURGE_REFUSED for a start during the scrub");
    end
    expect_reg(0, REG_STATUS, 32'h6, 32'h0, "STATUS purge bits after the refused start");
    env.wait_scrub();
    expect_reg(0, REG_STATUS, '1, 32'h1, "STATUS after the scrub");

    // Traffic again
    env.build_pool(2, 6);
    env.start_random(4);
    env.wait_quiet();
    checkpoint();
    env.finish("reset between edges in traffic, strays in the scrub, traffic again");
  endtask
endclass

// ----------------------------------------------------------------------------
// A write error on the dirty data of a back-invalidation, with no requester
// ----------------------------------------------------------------------------

class test_spec_binv_werr extends mhn_spec_err_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task expect_irq_low();
    env.wait_cycles(2);
    if (env.vifs[0].irq_err !== 1'b0) mhn_log::error("irq_err high after MEM_WERR was cleared");
  endtask

  task run();
    line_addr_t lines[$];
    line_addr_t victim;
    bit [31:0]  high;
    bit [31:0]  low;
    bit [31:0]  count;
    int         set;
    boot();
    set = $urandom_range(NUM_SETS - 1, 0);
    set_victim_enable(0, 1'b0);
    write_reg(0, REG_IRQ_ENABLE, 32'(1 << IRQ_MEM_WERR));
    for (int way = 0; way < NUM_WAYS; way++) begin
      lines.push_back(fresh_line(0, set));
      make_owned(way, lines[way], 1'b1);
    end
    foreach (lines[index]) env.mems[0].write_error[lines[index]] = AXI_RESP_SLVERR;
    write_reg(0, REG_CNT_BINV_OTHER, 32'h0);

    // The seventeenth line takes a way back-invalidated in place
    read_shared(40, fresh_line(0, set));
    env.wait_quiet();
    if (env.model.binv_starts[0] != 1) begin
      mhn_log::error($sformatf("%0d back-invalidations, expected 1", env.model.binv_starts[0]));
    end
    victim = env.model.last_binv_line[0];
    env.sb.lost_lines[victim] = 1'b1;
    read_reg(0, REG_CNT_BINV_OTHER, count);
    if (count != 1) mhn_log::error($sformatf("CNT_BINV_OTHER %0d, expected 1", count));
    read_reg(0, REG_WERR_ADDR_HI, high);
    read_reg(0, REG_WERR_ADDR_LO, low);
    if (high != (32'h8000_0000 | (32'(AXI_RESP_SLVERR) << 16) | 32'(mhn_addr::pa_of(victim) >> 32)) ||
        low != 32'(mhn_addr::pa_of(victim))) begin
      mhn_log::error($sformatf("WERR_ADDR %08h_%08h after the back-invalidation of %s", high, low,
                               mhn_addr::str(victim)));
    end
    expect_reg(0, REG_IRQ_STATUS, '1, 32'(1 << IRQ_MEM_WERR), "IRQ_STATUS after the failed write");
    if (env.vifs[0].irq_err !== 1'b1) mhn_log::error("irq_err low with MEM_WERR set and enabled");
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_MEM_WERR));
    expect_reg(0, REG_WERR_ADDR_HI, '1, high & 32'h7fff_ffff, "WERR_ADDR_HI fields kept after the clear");
    expect_reg(0, REG_WERR_ADDR_LO, '1, low, "WERR_ADDR_LO kept after the clear");
    expect_irq_low();
    foreach (lines[index]) begin
      if (lines[index] != victim) env.mems[0].write_error.delete(lines[index]);
    end
    set_victim_enable(0, 1'b1);
    checkpoint();
    env.finish($sformatf("write error on the back-invalidation of %s", mhn_addr::str(victim)));
  endtask
endclass

// ----------------------------------------------------------------------------
// Random traffic with every neighbour error and register traffic beside it
// ----------------------------------------------------------------------------

class test_spec_err_random extends mhn_spec_err_test;
  localparam int FirstIdle = 56;
  localparam int OfflineCore = 60;
  localparam int PurgeCore = 62;

  int unsigned actions;
  int unsigned strays        [TB_SLICES];
  int unsigned stray_count   [TB_SLICES];
  int unsigned refusals      [TB_SLICES];
  bit [6:0]    kinds_seen    [TB_SLICES];
  bit [5:0]    irq_expected  [TB_SLICES];
  bit [5:0]    irq_enable    [TB_SLICES];
  bit          offline_set   [TB_SLICES];
  bit          werr_lines    [TB_SLICES] [line_addr_t];
  int unsigned werr_since    [TB_SLICES];
  int unsigned flips;
  int unsigned double_flips;
  int unsigned audits;
  mhn_core_req core_reads    [$];
  resp_err_e   core_expected [$];
  mhn_io_req   io_writes     [$];
  bit          traffic_done;
  bit          thread_done;

  function new(mhn_env env);
    super.new(env);
    if (!$test$plusargs("cores=")) env.cfg.cores_active = FirstIdle;
  endfunction

  function int idle_core();
    return FirstIdle + $urandom_range(3, 0);
  endfunction

  // Memory read errors on a line of the slice, whole or per beat
  task read_error(int slice);
    line_addr_t  line;
    mhn_core_req handle;
    line = fresh_line(slice);
    if ($urandom_range(1, 0)) begin
      bit [1:0] resp;
      resp = 2'($urandom_range(AXI_RESP_DECERR, AXI_RESP_EXOKAY));
      env.mems[slice].read_error[line] = resp;
      if (resp != AXI_RESP_EXOKAY) env.model.read_error[line] = resp;
      core_expected.push_back(mhn_model::map_resp(resp));
    end else begin
      bit [3:0] beats;
      beats = 4'($urandom_range(15, 1));
      env.mems[slice].read_beat_error[line] = beats;
      env.model.read_beat_error[line] = beats;
      core_expected.push_back(ERR_OK);
    end
    handle = env.cores[idle_core()].queue_request(
        $urandom_range(1, 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE, line);
    core_reads.push_back(handle);
  endtask

  // A writeback or an I/O write that memory refuses
  task write_error(int slice);
    line_addr_t line;
    bit [1:0]   resp;
    line = fresh_line(slice);
    resp = $urandom_range(1, 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    if ($urandom_range(2, 0) == 0) begin
      // Dirty data that a forwarding snoop returns, with no requester waiting
      int owner;
      owner = idle_core();
      make_owned(owner, line, 1'b1);
      env.mems[slice].write_error[line] = resp;
      env.sb.lost_lines[line] = 1'b1;
      werr_lines[slice][line] = 1'b1;
      werr_since[slice]++;
      irq_expected[slice][IRQ_MEM_WERR] = 1'b1;
      read_shared(owner == FirstIdle + 3 ? FirstIdle : owner + 1, line);
    end else if ($urandom_range(1, 0)) begin
      mhn_core_req handle;
      int          core;
      core = idle_core();
      make_owned(core, line, 1'b1);
      env.mems[slice].write_error[line] = resp;
      env.sb.lost_lines[line] = 1'b1;
      werr_lines[slice][line] = 1'b1;
      werr_since[slice]++;
      irq_expected[slice][IRQ_MEM_WERR] = 1'b1;
      handle = env.cores[core].queue_request(REQ_WRITE_BACK_FULL, line);
      env.wait_done(handle);
    end else begin
      env.mems[slice].write_error[line] = resp;
      io_writes.push_back(env.ios[$urandom_range(NUM_IO - 1, 0)].queue_request(
                          REQ_WRITE_UNIQUE_FULL, line));
    end
  endtask

  // One flit that answers nothing; the DBIDs name no tracker, no CompAck
  // entry and no buffer line
  task stray(int slice);
    localparam int Source = 63;
    int dbid;
    dbid = $urandom_range(127, 64);
    case ($urandom_range(4, 0))
      0: env.xbar.inject_rsp(slice, stray_rsp(slice, RSP_COMP, Source, $urandom(), dbid));
      1: env.xbar.inject_rsp(slice, stray_rsp(slice, RSP_COMP_ACK, Source, $urandom(), dbid));
      2: env.xbar.inject_dat(slice, stray_dat(slice, DAT_COMP_DATA, Source, $urandom(), dbid,
                                              $urandom_range(1, 0)));
      3: env.xbar.inject_dat(slice, stray_dat(slice, DAT_COPY_BACK_WR_DATA, Source, $urandom(),
                                              dbid, $urandom_range(1, 0)));
      default:
      env.xbar.inject_dat(slice, stray_dat(slice, DAT_NON_COPY_BACK_WR_DATA, NUM_CORES + 7,
                                           $urandom(), dbid, $urandom_range(1, 0)));
    endcase
    strays[slice]++;
    stray_count[slice]++;
    irq_expected[slice][IRQ_UNEXP] = 1'b1;
    env.wait_cycles(100);
  endtask

  // One request that fails a field check
  task field_error(int slice);
    req_flit_t   flit;
    mhn_core_req handle;
    int          kind;
    int          core;
    line_addr_t  line;
    int unsigned errors_before;
    int unsigned start;
    line = fresh_line(slice);
    core = idle_core();
    flit = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE + slice);
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(line);
    kind = $urandom_range(6, 0);
    if (kind == FIELD_OFFLINE && !offline_set[slice]) kind = FIELD_CLASS;
    case (kind)
      FIELD_OPCODE: flit.opcode = req_op_e'(5'h1f);
      FIELD_SOURCE: begin
        flit.src_id = node_id_t'($urandom_range(95, NUM_REQ));
        flit.txn_id = txn_id_t'($urandom());
      end
      FIELD_CLASS: flit.opcode = REQ_READ_ONCE;
      FIELD_OFFLINE: core = OfflineCore;
      FIELD_ADDRESS: flit.addr = mhn_addr::pa_of(fresh_line(1 - slice));
      FIELD_ATOMIC: begin
        flit.opcode = REQ_ATOMIC_STORE;
        flit.size   = 3'd2;
        flit.addr   = flit.addr | 48'h1;
      end
      default: begin
        flit.credited = 1'b1;
        env.rule_check.allowed_violations++;
      end
    endcase
    errors_before = env.model.field_errors;
    if (kind == FIELD_SOURCE) begin
      env.xbar.send_req(flit);
    end else begin
      handle = env.cores[core].issue_raw(flit);
      env.wait_done(handle);
      if (handle.err != ERR_NDERR) begin
        mhn_log::error($sformatf("field check %0d: Comp err %s", kind, handle.err.name()));
      end
    end
    start = mhn_log::cycle;
    while (env.model.field_errors == errors_before) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 20000) mhn_log::fatal("no error Comp for a field check");
    end
    refusals[slice]++;
    kinds_seen[slice][kind] = 1'b1;
    irq_expected[slice][IRQ_REQ_ERR] = 1'b1;
  endtask

  // Register writes that software makes under traffic
  task register_write(int slice);
    bit [31:0] status;
    case ($urandom_range(7, 0))
      0: set_victim_enable(slice, $urandom_range(1, 0));
      1: begin
        irq_enable[slice] = 6'($urandom());
        write_reg(slice, REG_IRQ_ENABLE, 32'(irq_enable[slice]));
      end
      2: begin
        bit [5:0] clear;
        clear = 6'($urandom()) & 6'b100011;
        write_reg(slice, REG_IRQ_STATUS, 32'(clear));
        irq_expected[slice] &= ~clear;
      end
      3: begin
        write_reg(slice, REG_REQERR_SEEN, 32'h7f);
        kinds_seen[slice] = '0;
      end
      4: begin
        write_reg(slice, REG_UNEXP_COUNT, 32'h0);
        stray_count[slice] = 0;
      end
      5: begin
        offline_set[slice] = !offline_set[slice];
        write_reg(slice, REG_OFFLINE_HI, offline_set[slice] ? 32'(1 << (OfflineCore - 32)) : 32'h0);
        env.model.set_offline(slice, OfflineCore, offline_set[slice]);
      end
      6: begin
        read_reg(slice, REG_STATUS, status);
        write_reg(slice, REG_PURGE_TARGET, PurgeCore);
        write_reg(slice, REG_CTRL, 32'h2 | 32'($urandom_range(1, 0)));
        if (status[1]) irq_expected[slice][IRQ_PURGE_REFUSED] = 1'b1;
      end
      default: begin
        write_reg(slice, REG_TRK_HWM, 32'h0);
        write_reg(slice, 12'(REG_CNT_BINV_OVF + 4 * $urandom_range(2, 0)), 32'h0);
        write_reg(slice, REG_RETIRE_FREE, 32'hff);
      end
    endcase
  endtask

  // A single error on a check bit of any way, or two on an INV way
  // The row is read and written in one step between clock edges, so the way
  // read as INV is still INV when its second bit flips
  task row_error(int slice);
    int                 set;
    int                 way;
    int                 first;
    dir_row_t           row;
    logic [ENTRY_W-1:0] word;
    set   = env.pool_sets[$urandom_range(env.pool_sets.size() - 1, 0)];
    way   = $urandom_range(NUM_WAYS - 1, 0);
    first = ENTRY_W - 1 - $urandom_range(6, 0);
    @(negedge env.vifs[0].clk);
    backdoor_key.get();
    dir_access.read_row(slice, set, row);
    word        = ENTRY_W'(row.ways[way]);
    word[first] = ~word[first];
    if ($urandom_range(3, 0) == 0 && row.ways[way].entry.fmt == FMT_INV) begin
      word[first == ENTRY_W - 1 ? ENTRY_W - 2 : ENTRY_W - 1] ^= 1'b1;
      double_flips++;
    end
    row.ways[way] = coded_entry_t'(word);
    dir_access.write_row(slice, set, row);
    backdoor_key.put();
    flips++;
  endtask

  // Logs and interrupt bits against what this thread caused
  task audit(int slice);
    bit [31:0] value;
    bit        irq;
    read_with_irq(slice, REG_IRQ_STATUS, value, irq);
    audits++;
    if (irq !== ((value[5:0] & irq_enable[slice]) != 0)) begin
      mhn_log::error($sformatf(
                     "slice %0d: irq_err %b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
                     slice, irq, value[5:0], irq_enable[slice]));
    end
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if (bit_index inside {IRQ_REQ_ERR, IRQ_UNEXP, IRQ_PURGE_REFUSED} &&
          irq_expected[slice][bit_index] && !value[bit_index]) begin
        mhn_log::error($sformatf("slice %0d: IRQ_STATUS %02h, bit %0d not set", slice, value[5:0],
                                 bit_index));
      end
    end
    if (!irq_expected[slice][IRQ_REQ_ERR] && value[IRQ_REQ_ERR]) begin
      mhn_log::error($sformatf("slice %0d: REQ_ERR set with no refusal since its clear", slice));
    end
    if (!irq_expected[slice][IRQ_UNEXP] && value[IRQ_UNEXP]) begin
      mhn_log::error($sformatf("slice %0d: UNEXP set with no stray since its clear", slice));
    end
    expect_reg(slice, REG_UNEXP_COUNT, '1, stray_count[slice], "UNEXP_COUNT against the strays");
    expect_reg(slice, REG_REQERR_SEEN, '1, 32'(kinds_seen[slice]), "REQERR_SEEN against the refusals");
    expect_reg(slice, REG_REQERR_INFO, 32'h8000_0000, kinds_seen[slice] != 0 ? 32'h8000_0000 : 0,
               "REQERR_INFO valid against REQERR_SEEN");
    read_reg(slice, REG_WERR_ADDR_HI, value);
    if (value[31]) begin
      bit [31:0] low;
      line_addr_t line;
      read_reg(slice, REG_WERR_ADDR_LO, low);
      line = mhn_addr::line_of({value[15:0], low});
      if (!werr_lines[slice].exists(line) || low[5:0] != 0) begin
        mhn_log::error($sformatf("slice %0d: WERR_ADDR %08h_%08h names no failed write", slice,
                                 value, low));
      end
    end
  endtask

  task error_thread();
    while (!traffic_done) begin
      int slice;
      slice = $urandom_range(1, 0);
      actions++;
      case ($urandom_range(9, 0))
        0: read_error(slice);
        1: write_error(slice);
        2, 3: stray(slice);
        4, 5: field_error(slice);
        6, 7: register_write(slice);
        8: row_error(slice);
        default: audit(slice);
      endcase
      env.wait_cycles($urandom_range(60, 5));
    end
    thread_done = 1'b1;
  endtask

  task run();
    int unsigned traffic;
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_CNT_REQ, 32'h0);
      write_reg(slice, REG_CNT_RETRY, 32'h0);
    end
    env.start_random(env.cfg.requests_per_core);
    fork
      error_thread();
    join_none
    traffic = 0;
    while (traffic < FirstIdle) begin
      env.wait_cycles(200);
      traffic = 0;
      for (int core = 0; core < FirstIdle; core++) begin
        if (env.cores[core].requests_left == 0 && env.cores[core].outstanding() == 0) traffic++;
      end
    end
    traffic_done = 1'b1;
    while (!thread_done) env.wait_cycles(1);
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit [31:0] value;
      audit(slice);
      expect_reg(slice, REG_CNT_REQ, '1,
                 env.req_accepted[slice] - env.retry_acks[slice] - refusals[slice],
                 "CNT_REQ at the end");
      expect_reg(slice, REG_CNT_RETRY, '1, env.retry_acks[slice], "CNT_RETRY at the end");
      read_reg(slice, REG_IRQ_STATUS, value);
      if (werr_since[slice] != 0 && !value[IRQ_MEM_WERR] && irq_expected[slice][IRQ_MEM_WERR]) begin
        mhn_log::error($sformatf("slice %0d: MEM_WERR clear after failed writebacks", slice));
      end
    end
    foreach (core_reads[index]) begin
      env.wait_done(core_reads[index]);
      if (core_expected[index] != ERR_OK && core_reads[index].err != core_expected[index]) begin
        mhn_log::error($sformatf("read of a failing line ended with %s, expected %s",
                                 core_reads[index].err.name(), core_expected[index].name()));
      end
    end
    foreach (io_writes[index]) begin
      env.wait_io_done(io_writes[index]);
      if (io_writes[index].err == ERR_OK) mhn_log::error("I/O write to a failing line ended OK");
    end
    checkpoint();
    env.finish($sformatf(
               "%0d actions: strays %0d/%0d, refusals %0d/%0d, row flips %0d (%0d double), audits %0d, failed reads %0d, failed writes %0d/%0d",
               actions, strays[0], strays[1], refusals[0], refusals[1], flips, double_flips, audits,
               core_reads.size(), werr_since[0] + werr_since[1], io_writes.size()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_spec_err_test_create(string name, mhn_env env);
  test_spec_axi_resp       axi_resp_test;
  test_spec_read_beat_err  read_beat_err_test;
  test_spec_field_credit   field_credit_test;
  test_spec_offline_return offline_return_test;
  test_spec_unexp_kinds    unexp_kinds_test;
  test_spec_reset_async    reset_async_test;
  test_spec_err_random     err_random_test;
  test_spec_binv_werr      binv_werr_test;
  case (name)
    "spec_axi_resp": begin
      axi_resp_test = new(env);
      return axi_resp_test;
    end
    "spec_read_beat_err": begin
      read_beat_err_test = new(env);
      return read_beat_err_test;
    end
    "spec_field_credit": begin
      field_credit_test = new(env);
      return field_credit_test;
    end
    "spec_offline_return": begin
      offline_return_test = new(env);
      return offline_return_test;
    end
    "spec_unexp_kinds": begin
      unexp_kinds_test = new(env);
      return unexp_kinds_test;
    end
    "spec_reset_async": begin
      reset_async_test = new(env);
      return reset_async_test;
    end
    "spec_binv_werr": begin
      binv_werr_test = new(env);
      return binv_werr_test;
    end
    "spec_err_random": begin
      err_random_test = new(env);
      return err_random_test;
    end
    default: return null;
  endcase
endfunction
