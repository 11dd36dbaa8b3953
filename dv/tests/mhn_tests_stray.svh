// ============================================================================
// mhn_tests_stray.svh  Stray write and snoop data at a read's buffer line
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

// Cores SharerA and SharerB hold the line in SC, and Reader sends ReadUnique,
// which snoops both with SnpInvalidate and waits in a buffer line for their
// answers. The stray flits go in through xbar.inject_dat, which passes the
// requester checker by. That is the only exemption of these tests, and every
// flit that the cores send themselves is still checked.
class mhn_stray_test extends mhn_spec_err_test;

  localparam int SharerA = 10;
  localparam int SharerB = 11;
  localparam int Reader = 12;
  localparam int StrayNode = 40;
  localparam int BlockerA = 20;
  localparam int BlockerB = 21;
  localparam int BlockerReader = 22;
  localparam int StrayTxn = 'h5a;
  localparam int SnoopHold = 60;
  localparam int Settle = 50;

  line_addr_t  line;
  mhn_core_req reader;
  line_addr_t  blocked_line;
  mhn_core_req blocked_reader;
  int          trk;
  int unsigned held_cycle;

  // Slice 0 ports, by clock edges counted from the start of the watch
  bit          watching;
  int unsigned edges;
  int          read_id;
  int          r_beats;
  int unsigned r_last_edge;
  int unsigned snp_resp_edges[$];
  int unsigned comp_data_edges[$];
  int          comp_data_ids[$];

  // Expected registers and model strays
  int          expected_unexp;
  bit   [31:0] expected_info;
  int          expected_strays;
  line_data_t  stray_bytes;

  function new(mhn_env env);
    super.new(env);
    trk     = -1;
    read_id = -1;
  endfunction

  static function bit [31:0] dat_info(dat_op_e opcode, int txn, int source);
    return 32'hc000_0000 | (32'(opcode) << 24) | (32'(txn & 'hff) << 16) | (32'(source) << 8);
  endfunction

  function line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Both flits of one data message, offered at once
  function void inject_message(dat_op_e opcode, int source, int txn, int dbid, cstate_e resp,
                               bit dirty, line_data_t data);
    dat_flit_t flit;
    for (int beat = 0; beat < 2; beat++) begin
      flit            = stray_dat(0, opcode, source, txn, dbid, beat[0]);
      flit.resp       = resp;
      flit.pass_dirty = dirty;
      flit.data       = data[beat*256+:256];
      env.xbar.inject_dat(0, flit);
    end
  endfunction

  // Sampled at the clock edge before the design updates, as the environment
  // samples the ports
  task watch();
    virtual mhn_port_if vif;
    vif = env.vifs[0];
    while (watching) begin
      @(posedge vif.clk);
      edges++;
      if (vif.arvalid && vif.arready && vif.araddr[47:6] == line) read_id = int'(vif.arid);
      if (vif.rvalid && vif.rready && read_id >= 0 && int'(vif.rid) == read_id) begin
        r_beats++;
        if (vif.rlast) r_last_edge = edges;
      end
      if (vif.rsp_in_valid && vif.rsp_in_ready && vif.rsp_in_flit.opcode == RSP_SNP_RESP &&
          trk >= 0 && int'(vif.rsp_in_flit.txn_id) == trk) begin
        snp_resp_edges.push_back(edges);
      end
      if (vif.dat_out_valid && vif.dat_out_ready && vif.dat_out_flit.opcode == DAT_COMP_DATA &&
          reader != null && int'(vif.dat_out_flit.tgt_id) == Reader &&
          int'(vif.dat_out_flit.txn_id) == reader.txn) begin
        comp_data_edges.push_back(edges);
        comp_data_ids.push_back(int'(vif.dat_out_flit.data_id));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // The read
  // --------------------------------------------------------------------------

  // SH2(SharerA, SharerB) with the snoops held at both sharers, and the
  // ReadUnique of Reader. A ReadUnique of another line waits for its own
  // held snoops meanwhile, so that the read under test does not get the
  // tracker whose index equals the zero DBID of snoop data.
  task start_read();
    int unsigned start;
    line         = fresh_line(0);
    blocked_line = fresh_line(0);
    make_shared(line, '{SharerA, SharerB});
    expect_state(line, $sformatf("SH2(%0d,%0d)", SharerA, SharerB));
    make_shared(blocked_line, '{BlockerA, BlockerB});
    env.wait_quiet();
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'h0, "UNEXP_COUNT before the read");
    expect_reg(0, REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS before the read");

    env.cores[BlockerA].hold_snoops(blocked_line);
    env.cores[BlockerB].hold_snoops(blocked_line);
    blocked_reader = env.cores[BlockerReader].queue_request(REQ_READ_UNIQUE, blocked_line);
    start = mhn_log::cycle;
    while (env.cores[BlockerA].snoops_waiting(blocked_line) == 0 ||
           env.cores[BlockerB].snoops_waiting(blocked_line) == 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 2000) mhn_log::fatal("the other ReadUnique never snooped");
    end

    env.cores[SharerA].hold_snoops(line);
    env.cores[SharerB].hold_snoops(line);
    watching = 1'b1;
    fork
      watch();
    join_none
    reader = env.cores[Reader].queue_request(REQ_READ_UNIQUE, line);
  endtask

  // The SnpInvalidate held at one sharer, whose TxnID names the tracker of
  // the ReadUnique
  task wait_snooped(int core);
    snp_flit_t   snoop;
    int unsigned start;
    start = mhn_log::cycle;
    while (env.cores[core].snoops_waiting(line) == 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 2000) mhn_log::fatal($sformatf("core %0d was never snooped", core));
    end
    snoop = env.cores[core].snoops_held[line][0];
    if (snoop.opcode != SNP_INVALIDATE || (trk >= 0 && int'(snoop.txn_id) != trk) ||
        snoop.txn_id == env.cores[BlockerA].snoops_held[blocked_line][0].txn_id) begin
      mhn_log::fatal($sformatf("ReadUnique from SH2 snooped core %0d with %s txn %0d", core,
                               snoop.opcode.name(), snoop.txn_id));
    end
    trk = int'(snoop.txn_id);
  endtask

  task wait_sharers_snooped();
    wait_snooped(SharerA);
    wait_snooped(SharerB);
    held_cycle = mhn_log::cycle;
  endtask

  task wait_read_data();
    int unsigned start;
    start = mhn_log::cycle;
    while (r_last_edge == 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 2000) mhn_log::fatal("the R beats of the ReadUnique never came");
    end
    if (read_id != trk) begin
      mhn_log::error($sformatf("ARID %0d, but the snoops carry tracker %0d", read_id, trk));
    end
  endtask

  // The sharers answer SnpResp I once the hold is over
  task release_sharers(int unsigned not_before);
    while (mhn_log::cycle < not_before) env.wait_cycles(1);
    env.cores[SharerA].release_snoops(line);
    env.cores[SharerB].release_snoops(line);
  endtask

  // One CompData UC of two flits after both SnpResp, with the memory line,
  // then CompAck and EX(Reader). The snoops held no dirty data, so nothing
  // may reach memory.
  task finish_read();
    env.wait_done(reader);
    env.wait_cycles(Settle);
    expect_grant(reader, ST_UC);
    if (reader.data == stray_bytes) begin
      mhn_log::error($sformatf("CompData of ReadUnique txn %0d carries the stray bytes",
                               reader.txn));
    end else if (reader.data != env.sb.latest(line)) begin
      mhn_log::error($sformatf("CompData of ReadUnique txn %0d is not the line in memory",
                               reader.txn));
    end
    if (comp_data_edges.size() != 2 || comp_data_ids.sum() != 1) begin
      mhn_log::error($sformatf("CompData of ReadUnique txn %0d left as %0d flits with data_id %p",
                               reader.txn, comp_data_edges.size(), comp_data_ids));
    end
    if (snp_resp_edges.size() != 2) begin
      mhn_log::error($sformatf("%0d SnpResp for tracker %0d at slice 0, expected 2",
                               snp_resp_edges.size(), trk));
    end
    foreach (snp_resp_edges[index]) begin
      if (comp_data_edges.size() != 0 && comp_data_edges[0] <= snp_resp_edges[index]) begin
        mhn_log::error($sformatf("CompData of ReadUnique txn %0d left at edge %0d, before SnpResp at %0d",
                                 reader.txn, comp_data_edges[0], snp_resp_edges[index]));
      end
    end
    if (r_beats != 2) mhn_log::error($sformatf("%0d R beats for ARID %0d", r_beats, read_id));
    if (env.mems[0].writes_of(line) != 0) begin
      mhn_log::error($sformatf("%0d memory writes of %s", env.mems[0].writes_of(line),
                               mhn_addr::str(line)));
    end
    expect_state(line, $sformatf("EX(%0d)", Reader));
    if (env.cores[SharerA].state_of(line) != CS_I || env.cores[SharerB].state_of(line) != CS_I) begin
      mhn_log::error("a sharer still holds the line after the ReadUnique");
    end
  endtask

  // --------------------------------------------------------------------------
  // Registers and legal data next to the strays
  // --------------------------------------------------------------------------

  task check_unexp(string when);
    env.wait_cycles(30);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'(expected_unexp), {"UNEXP_COUNT ", when});
    expect_reg(0, REG_IRQ_STATUS, '1, 32'(1 << IRQ_UNEXP), {"IRQ_STATUS ", when});
    expect_reg(0, REG_UNEXP_INFO, '1, expected_info, {"UNEXP_INFO ", when});
  endtask

  // Snoop data into lines reserved for it, SnpOnce from a ReadOnce and
  // SnpUnique from a WriteUniquePtl to the owner in UD, and write data after
  // DBIDResp. The read of SharerA checks the merged line.
  task legal_neighbours();
    mhn_io_req handle;
    env.cores[Reader].store(line);
    io_request(0, REQ_READ_ONCE, line, handle);
    if (handle.err != ERR_OK) mhn_log::error($sformatf("ReadOnce ended with %s", handle.err.name()));
    io_request(1, REQ_WRITE_UNIQUE_PTL, line, handle);
    if (handle.err != ERR_OK) begin
      mhn_log::error($sformatf("WriteUniquePtl ended with %s", handle.err.name()));
    end
    expect_state(line, "INV");
    read_shared(SharerA, line);
    expect_state(line, $sformatf("EX(%0d)", SharerA));
    check_unexp("after the snoop data and write data that were due");
  endtask

  task end_test(string summary);
    watching = 1'b0;
    env.cores[BlockerA].release_snoops(blocked_line);
    env.cores[BlockerB].release_snoops(blocked_line);
    env.wait_done(blocked_reader);
    expect_grant(blocked_reader, ST_UC);
    checkpoint();
    if (env.model.strays[0] != expected_strays) begin
      mhn_log::error($sformatf("model counted %0d stray snoop data messages, expected %0d",
                               env.model.strays[0], expected_strays));
    end
    env.finish($sformatf("%s, tracker %0d, UNEXP_COUNT %0d, injected past the requester checker",
                         summary, trk, expected_unexp));
  endtask
endclass

// ----------------------------------------------------------------------------
// NonCopyBackWrData naming the tracker of a read that waits in its buffer line
// ----------------------------------------------------------------------------

class test_stray_write_data extends mhn_stray_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    boot();
    no_backpressure();
    start_read();
    wait_sharers_snooped();
    wait_read_data();
    env.wait_cycles(2);
    stray_bytes = random_line();
    inject_message(DAT_NON_COPY_BACK_WR_DATA, StrayNode, StrayTxn, trk, ST_I, 1'b0, stray_bytes);
    expected_unexp = 2;
    expected_info  = dat_info(DAT_NON_COPY_BACK_WR_DATA, StrayTxn, StrayNode);
    env.wait_cycles(10);
    release_sharers(held_cycle + SnoopHold);
    finish_read();
    check_unexp("after NonCopyBackWrData with the DBID of a read");
    legal_neighbours();
    end_test("NonCopyBackWrData with no DBIDResp, dbid of a ReadUnique's buffer line");
  endtask
endclass

// ----------------------------------------------------------------------------
// SnpRespData from a node that was not snooped, naming a tracker whose snoops
// are SnpInvalidate
// ----------------------------------------------------------------------------

class test_stray_snoop_data extends mhn_stray_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    boot();
    no_backpressure();
    env.model.strays_expected = 1'b1;
    start_read();
    wait_sharers_snooped();
    wait_read_data();
    env.wait_cycles(2);
    stray_bytes = random_line();
    inject_message(DAT_SNP_RESP_DATA, StrayNode, trk, 0, ST_I, 1'b1, stray_bytes);
    expected_unexp  = 2;
    expected_info   = dat_info(DAT_SNP_RESP_DATA, trk, StrayNode);
    expected_strays = 1;
    env.wait_cycles(10);
    release_sharers(held_cycle + SnoopHold);
    finish_read();
    check_unexp("after SnpRespData for a tracker that sent SnpInvalidate");
    legal_neighbours();
    end_test("dirty SnpRespData from a node not snooped, TxnID of a ReadUnique");
  endtask
endclass

// ----------------------------------------------------------------------------
// Both sharers answer SnpInvalidate with SnpRespData, then with SnpResp I
// ----------------------------------------------------------------------------

class test_snoop_inv_data extends mhn_stray_test;
  localparam int AnswerGap = 12;

  int first_answer;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Each sharer answers its own snoop with data as it arrives, then with
  // SnpResp I
  task answer_with_data(int core);
    wait_snooped(core);
    if (first_answer < 0) first_answer = core;
    inject_message(DAT_SNP_RESP_DATA, core, trk, 0, ST_I, 1'b0, env.sb.latest(line));
    env.wait_cycles(AnswerGap);
    env.cores[core].release_snoops(line);
  endtask

  task run();
    boot();
    no_backpressure();
    env.model.strays_expected = 1'b1;
    first_answer = -1;
    start_read();
    fork
      answer_with_data(SharerA);
      answer_with_data(SharerB);
    join
    expected_unexp  = 4;
    expected_info   = dat_info(DAT_SNP_RESP_DATA, trk, first_answer);
    expected_strays = 2;
    finish_read();
    check_unexp("after SnpRespData in answer to SnpInvalidate");
    legal_neighbours();
    end_test("SnpRespData then SnpResp I from both sharers for SnpInvalidate");
  endtask
endclass

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_stray_test_create(string name, mhn_env env);
  test_stray_write_data write_data_test;
  test_stray_snoop_data snoop_data_test;
  test_snoop_inv_data   inv_data_test;
  case (name)
    "stray_write_data": begin
      write_data_test = new(env);
      return write_data_test;
    end
    "stray_snoop_data": begin
      snoop_data_test = new(env);
      return snoop_data_test;
    end
    "snoop_inv_data": begin
      inv_data_test = new(env);
      return inv_data_test;
    end
    default: return null;
  endcase
endfunction
