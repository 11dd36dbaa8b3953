// ============================================================================
// mhn_tests_flows.svh  Request flows, snoops, credits and ordering
// ============================================================================

// ----------------------------------------------------------------------------
// Port monitor of the flow tests
// ----------------------------------------------------------------------------

// Checks at the slice ports that no Comp or CompData of a request leaves
// while a snoop of its line is unanswered, and the memory order of one line:
// a later write uses the AWID of an earlier one without BRESP, at most four
// writes per AWID, and no AR while a write of the line has no BRESP. It also
// logs CreditGrants, requests and reads for the directed checks.
class mhn_flow_monitor;

  localparam int MaxWritesPerId = 4;

  mhn_env      env;

  // Requests by slice and requester key
  line_addr_t  req_line    [TB_SLICES][int];
  req_op_e     req_op      [TB_SLICES][int];
  int unsigned req_cycle   [TB_SLICES][int];

  // Snoops without a complete answer at the slice
  line_addr_t  snp_line    [TB_SLICES][int];
  int          snp_open    [TB_SLICES][int];
  int          snp_flits   [TB_SLICES][int];
  int          line_open   [TB_SLICES][line_addr_t];
  int unsigned last_answer [TB_SLICES][line_addr_t];

  // Memory writes without BRESP
  int          write_open  [TB_SLICES][line_addr_t];
  int          write_id    [TB_SLICES][line_addr_t];
  line_addr_t  id_lines    [TB_SLICES][64][$];
  bit          ar_waiting  [TB_SLICES];
  int unsigned ar_cycles   [TB_SLICES][line_addr_t][$];

  // Logs
  int          grants      [TB_SLICES][$];
  int unsigned grant_cycles[TB_SLICES][$];
  int unsigned comps_checked;
  int unsigned ars_checked;
  int unsigned aws_checked;

  function new(mhn_env env);
    this.env = env;
  endfunction

  function void start();
    fork
      run();
    join_none
  endfunction

  static function int key_of(int source, int txn);
    return source * 256 + txn;
  endfunction

  // The Comp or CompData of these requests is sent before the request
  // completes, so every snoop of its line must be answered by then. The
  // final response of an Evict, ReadOnce, I/O write or atomic may leave
  // after the next request of the line began.
  static function bit waits_for_snoops(req_op_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
  endfunction

  function void check_final(int slice, int target, int txn, string what);
    int         key;
    line_addr_t line;
    key = key_of(target, txn);
    if (!req_line[slice].exists(key)) return;
    if (!waits_for_snoops(req_op[slice][key])) return;
    line = req_line[slice][key];
    comps_checked++;
    if (line_open[slice].exists(line) && line_open[slice][line] > 0) begin
      mhn_log::error($sformatf(
                     {"slice %0d: %s to %0d txn %0d for %s %s while %0d snoops of the line ",
                      "are unanswered"},
                     slice, what, target, txn, req_op[slice][key].name(), mhn_addr::str(line),
                     line_open[slice][line]));
    end
  endfunction

  function void answered(int slice, int txn);
    line_addr_t line;
    if (!snp_open[slice].exists(txn) || snp_open[slice][txn] <= 0) return;
    snp_open[slice][txn]--;
    line = snp_line[slice][txn];
    line_open[slice][line]--;
    last_answer[slice][line] = mhn_log::cycle;
  endfunction

  task run();
    forever begin
      @(posedge env.vifs[0].clk);
      if (env.in_reset) begin
        clear();
        continue;
      end
      for (int slice = 0; slice < TB_SLICES; slice++) sample(slice);
    end
  endtask

  function void clear();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      snp_open[slice].delete();
      snp_flits[slice].delete();
      line_open[slice].delete();
      write_open[slice].delete();
      write_id[slice].delete();
      for (int id = 0; id < 64; id++) id_lines[slice][id].delete();
      ar_waiting[slice] = 1'b0;
    end
  endfunction

  function void sample(int slice);
    virtual mhn_port_if vif;
    vif = env.vifs[slice];

    // Outputs first: a flit shown in this cycle was chosen before any input
    // taken in this cycle
    if (vif.snp_valid && vif.snp_ready) begin
      int txn;
      txn = int'(vif.snp_flit.txn_id);
      if (!snp_open[slice].exists(txn)) snp_open[slice][txn] = 0;
      snp_open[slice][txn]++;
      snp_line[slice][txn] = vif.snp_flit.addr;
      if (!line_open[slice].exists(vif.snp_flit.addr)) line_open[slice][vif.snp_flit.addr] = 0;
      line_open[slice][vif.snp_flit.addr]++;
    end
    if (vif.rsp_out_valid) begin
      rsp_flit_t flit;
      flit = vif.rsp_out_flit;
      if (flit.opcode == RSP_COMP && !(flit.err == ERR_NDERR && flit.dbid == 0)) begin
        check_final(slice, flit.tgt_id, flit.txn_id, "Comp");
      end
      if (flit.opcode == RSP_CREDIT_GRANT && vif.rsp_out_ready) begin
        grants[slice].push_back(flit.tgt_id);
        grant_cycles[slice].push_back(mhn_log::cycle);
      end
    end
    if (vif.dat_out_valid && vif.dat_out_flit.opcode == DAT_COMP_DATA) begin
      check_final(slice, vif.dat_out_flit.tgt_id, vif.dat_out_flit.txn_id, "CompData");
    end

    // Memory: a new AR is checked against writes entered before it
    if (vif.arvalid && !ar_waiting[slice]) begin
      line_addr_t line;
      line = vif.araddr[47:6];
      ars_checked++;
      ar_cycles[slice][line].push_back(mhn_log::cycle);
      if (write_open[slice].exists(line) && write_open[slice][line] > 0) begin
        mhn_log::error($sformatf("slice %0d: AR of %s while %0d writes of the line have no BRESP",
                                 slice, mhn_addr::str(line), write_open[slice][line]));
      end
    end
    ar_waiting[slice] = vif.arvalid && !vif.arready;
    if (vif.awvalid && vif.awready) begin
      line_addr_t line;
      int         id;
      line = vif.awaddr[47:6];
      id   = int'(vif.awid);
      aws_checked++;
      if (write_open[slice].exists(line) && write_open[slice][line] > 0 &&
          write_id[slice][line] != id) begin
        mhn_log::error($sformatf("slice %0d: write of %s with AWID %0d, an earlier one has %0d",
                                 slice, mhn_addr::str(line), id, write_id[slice][line]));
      end
      if (!write_open[slice].exists(line)) write_open[slice][line] = 0;
      write_open[slice][line]++;
      write_id[slice][line] = id;
      id_lines[slice][id].push_back(line);
      if (id_lines[slice][id].size() > MaxWritesPerId) begin
        mhn_log::error($sformatf("slice %0d: %0d writes with AWID %0d have no BRESP", slice,
                                 id_lines[slice][id].size(), id));
      end
    end
    if (vif.bvalid && vif.bready) begin
      int id;
      id = int'(vif.bid);
      if (id_lines[slice][id].size() != 0) begin
        line_addr_t line;
        line = id_lines[slice][id].pop_front();
        write_open[slice][line]--;
      end
    end

    // Inputs
    if (vif.req_valid && vif.req_ready) begin
      int key;
      key                    = key_of(vif.req_flit.src_id, vif.req_flit.txn_id);
      req_line[slice][key]   = vif.req_flit.addr[47:6];
      req_op[slice][key]     = vif.req_flit.opcode;
      req_cycle[slice][key]  = mhn_log::cycle;
    end
    if (vif.rsp_in_valid && vif.rsp_in_ready &&
        vif.rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
      answered(slice, vif.rsp_in_flit.txn_id);
    end
    if (vif.dat_in_valid && vif.dat_in_ready &&
        vif.dat_in_flit.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED}) begin
      int txn;
      txn = int'(vif.dat_in_flit.txn_id);
      if (!snp_flits[slice].exists(txn)) snp_flits[slice][txn] = 0;
      snp_flits[slice][txn]++;
      if (snp_flits[slice][txn] % 2 == 0) answered(slice, txn);
    end
  endfunction

  // Handshake cycle of a request, or 0
  function int unsigned arrival(int slice, int source, int txn);
    int key;
    key = key_of(source, txn);
    return req_cycle[slice].exists(key) ? req_cycle[slice][key] : 0;
  endfunction

  function string summary();
    return $sformatf("port checks: %0d Comp or CompData, %0d AR, %0d AW", comps_checked,
                     ars_checked, aws_checked);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Common steps of the flow tests
// ----------------------------------------------------------------------------

class mhn_flow_test extends mhn_amo_test;

  mhn_flow_monitor monitor;

  function new(mhn_env env);
    super.new(env);
    monitor = new(env);
  endfunction

  function void fixed_mesh(int latency);
    no_backpressure();
    env.cfg.mesh_latency_min = latency;
    env.cfg.mesh_latency_max = latency;
  endfunction

  function int writes(line_addr_t line);
    return env.mems[mhn_addr::slice_of_line(line)].writes_of(line);
  endfunction

  function int reads(line_addr_t line);
    int slice;
    slice = mhn_addr::slice_of_line(line);
    return monitor.ar_cycles[slice].exists(line) ? monitor.ar_cycles[slice][line].size() : 0;
  endfunction

  function void expect_count(string what, int seen, int expected);
    if (seen != expected) mhn_log::error($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // A WriteBackFull whose data is held in the mesh keeps its tracker until
  // the data arrives, delay cycles after the CompDBIDResp
  function mhn_core_req writeback_hold(int core, line_addr_t line, int delay);
    env.xbar.add_rule(1'b1, core, HOME_NODE_BASE + mhn_addr::slice_of_line(line),
                      int'(DAT_COPY_BACK_WR_DATA), delay, 2);
    return env.cores[core].queue_request(REQ_WRITE_BACK_FULL, line);
  endfunction

  // Read misses that keep their trackers while memory holds its data
  task fill_reads(int slice, int count, int first_core, ref mhn_core_req handles[$]);
    env.mems[slice].hold_reads = 1'b1;
    for (int index = 0; index < count; index++) begin
      handles.push_back(env.cores[first_core+index%8].queue_request(REQ_READ_SHARED,
                                                                    fresh_line(slice)));
    end
  endtask

  task wait_until_retried(mhn_core_req handle, string what, int limit = 2000);
    int unsigned start;
    start = mhn_log::cycle;
    while (!handle.retried && !handle.done && mhn_log::cycle - start < limit) env.wait_cycles(1);
    if (!handle.retried) mhn_log::error($sformatf("%s was not refused with RetryAck", what));
  endtask

  task wait_grant(int slice, int target, int count, int limit);
    int unsigned start;
    int          seen;
    start = mhn_log::cycle;
    do begin
      env.wait_cycles(1);
      seen = 0;
      for (int index = 0; index < monitor.grants[slice].size(); index++) begin
        if (monitor.grants[slice][index] == target) seen++;
      end
    end while (seen < count && mhn_log::cycle - start < limit);
    if (seen < count) begin
      mhn_log::error($sformatf("slice %0d: %0d CreditGrants to %0d in %0d cycles, expected %0d",
                               slice, seen, target, limit, count));
    end
  endtask

  // Takes the next snoop of a line away from the core model, so that the
  // test can answer it in a way that the model never chooses
  task take_snoop(int core, line_addr_t line, output snp_flit_t flit);
    int unsigned start;
    start = mhn_log::cycle;
    while (env.cores[core].snoops_waiting(line) == 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 2000) mhn_log::fatal($sformatf("core %0d got no snoop", core));
    end
    flit = env.cores[core].snoops_held[line][0];
    env.cores[core].snoops_held.delete(line);
    env.cores[core].snoop_hold.delete(line);
  endtask

  task finish_flows(string summary);
    checkpoint();
    env.finish({summary, "; ", monitor.summary()});
  endtask

endclass

// ----------------------------------------------------------------------------
// Tracker count, RetryAck with none free, and a free tracker held for a credit
// ----------------------------------------------------------------------------

// One tracker is held by a writeback whose data waits in the mesh and the
// others by read misses whose memory data is held. Exactly NUM_TRK requests
// are taken without RetryAck, and the next one is refused. When the
// writeback's data frees its tracker, the tracker is reserved for the owed
// credit, so an uncredited request sent before the credited resend arrives
// is refused although a tracker is idle.
class test_flows_trackers extends mhn_flow_test;
  localparam int Writer = 2;
  localparam int First = 60;
  localparam int Second = 61;
  localparam int ResendDelay = 300;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req        writeback;
    mhn_core_req        reads     [$];
    mhn_core_req        first;
    mhn_core_req        second;
    line_addr_t         line;
    int unsigned        taken;
    int unsigned        grant_cycle;
    fixed_mesh(4);
    boot();
    monitor.start();
    line = fresh_line(0);
    make_owned(Writer, line, 1'b1);
    env.wait_quiet();
    taken = env.req_accepted[0];

    writeback = writeback_hold(Writer, line, 600);
    env.wait_done(writeback);
    fill_reads(0, NUM_TRK - 1, 30, reads);
    env.wait_cycles(300);
    expect_count("requests taken with every tracker filled", env.req_accepted[0] - taken, NUM_TRK);
    expect_count("RetryAcks while trackers were free", env.retry_acks[0], 0);

    first = env.cores[First].queue_request(REQ_READ_SHARED, fresh_line(0));
    wait_until_retried(first, "a request with no tracker free");
    env.xbar.add_rule(1'b0, First, HOME_NODE_BASE, -1, ResendDelay, 1);

    // The writeback's data frees one tracker, which goes to the owed credit
    wait_grant(0, First, 1, 3000);
    grant_cycle = monitor.grant_cycles[0][0];
    env.wait_cycles(40);
    second = env.cores[Second].queue_request(REQ_READ_SHARED, fresh_line(0));
    wait_until_retried(second, "an uncredited request while the free tracker is reserved", 400);
    if (monitor.arrival(0, First, first.txn) > grant_cycle) begin
      mhn_log::error("the credited resend arrived before the uncredited request; no window tested");
    end

    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    env.wait_done(first, 40000);
    env.wait_done(second, 40000);
    expect_count("CreditGrants", env.credit_grants[0], 2);
    finish_flows($sformatf("%0d trackers taken, grant at %0d, uncredited request refused at +%0d",
                           NUM_TRK, grant_cycle,
                           monitor.arrival(0, Second, second.txn) - grant_cycle));
  endtask
endclass

// ----------------------------------------------------------------------------
// CreditGrant round-robin order over cores and I/O nodes
// ----------------------------------------------------------------------------

// Eleven writebacks whose data arrive about 60 cycles apart free one tracker
// at a time, and read misses hold the rest. Core 3 owes four credits, core 10
// four, core 45 one and I/O node 66 two. Core 10's resends are held in the
// mesh, so it holds three unused credits after its third grant and is
// passed over. The grants must follow the round-robin order of the
// specification from node 0 after reset. Core 3 uses its credits for its
// retried requests in reverse order.
class test_flows_credit_rr extends mhn_flow_test;
  localparam int Writers = 11;
  localparam int FirstWriter = 20;
  localparam int Slow = 10;
  localparam int SlowDelay = 1000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Grant order from the specification: after the last granted node, the
  // next node with an owed credit and fewer than three unused ones
  static function void round_robin(int owed_in[int], bit slow[int], int count, ref int order[$]);
    int owed  [int];
    int unused[int];
    int last;
    owed = owed_in;
    last = NUM_REQ - 1;
    order.delete();
    repeat (count) begin
      int chosen;
      chosen = -1;
      for (int step = 1; step <= NUM_REQ; step++) begin
        int node;
        node = (last + step) % NUM_REQ;
        if (owed.exists(node) && owed[node] > 0 &&
            !(unused.exists(node) && unused[node] >= 3)) begin
          chosen = node;
          break;
        end
      end
      if (chosen < 0) break;
      order.push_back(chosen);
      owed[chosen]--;
      if (slow.exists(chosen)) unused[chosen] = unused.exists(chosen) ? unused[chosen] + 1 : 1;
      last = chosen;
    end
  endfunction

  task run();
    mhn_core_req writebacks[$];
    mhn_core_req reads     [$];
    mhn_core_req retried   [$];
    mhn_io_req   io_retried[$];
    line_addr_t  lines     [$];
    int          owed      [int];
    bit          slow      [int];
    int          expected  [$];
    string       seen;
    fixed_mesh(4);
    boot();
    monitor.start();
    for (int index = 0; index < Writers; index++) begin
      lines.push_back(fresh_line(0));
      writebacks.push_back(env.cores[FirstWriter+index].queue_request(REQ_READ_UNIQUE,
                                                                       lines[index]));
    end
    foreach (writebacks[index]) env.wait_done(writebacks[index]);
    foreach (lines[index]) env.cores[FirstWriter+index].store(lines[index]);
    writebacks.delete();
    env.wait_quiet();
    // The data buffer takes eight writebacks at a time. The last three get
    // their CompDBIDResp as the first three free their lines, so their data
    // is held for less time, and the trackers free in order 60 cycles apart.
    foreach (lines[index]) begin
      writebacks.push_back(writeback_hold(FirstWriter + index, lines[index],
                                          index < 8 ? 700 + 60 * index : 480));
    end
    foreach (writebacks[index]) begin
      while (writebacks[index].issue_cycle == 0 ||
             monitor.arrival(0, FirstWriter + index, writebacks[index].txn) == 0) begin
        env.wait_cycles(1);
      end
    end
    fill_reads(0, NUM_TRK - Writers, 50, reads);
    env.wait_cycles(300);
    expect_count("RetryAcks before the trackers were full", env.retry_acks[0], 0);

    owed = '{3: 4, Slow: 4, 45: 1, 66: 2};
    slow = '{Slow: 1'b1};
    foreach (owed[node]) begin
      for (int index = 0; index < owed[node]; index++) begin
        if (node < NUM_CORES) begin
          retried.push_back(env.cores[node].queue_request(REQ_READ_SHARED, fresh_line(0)));
        end else begin
          io_retried.push_back(env.ios[node-NUM_CORES].queue_request(REQ_READ_ONCE,
                                                                      fresh_line(0)));
        end
      end
    end
    while (env.retry_acks[0] < 11 && mhn_log::cycle < 100000) env.wait_cycles(1);
    env.xbar.add_rule(1'b0, Slow, HOME_NODE_BASE, -1, SlowDelay, 3);

    // Core 3 spends its credits on its retried requests in reverse order
    env.cores[3].retry_queue[0].reverse();
    expect_count("RetryAcks of the owed requests", env.retry_acks[0], 11);

    // Ten grants follow the writebacks; the eleventh waits for core 10
    round_robin(owed, slow, Writers, expected);
    while (monitor.grants[0].size() < expected.size() && mhn_log::cycle < 100000) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(300);
    seen = "";
    for (int index = 0; index < monitor.grants[0].size(); index++) begin
      seen = {seen, $sformatf(" %0d", monitor.grants[0][index])};
    end
    if (monitor.grants[0].size() != expected.size()) begin
      mhn_log::error($sformatf("%0d grants before core %0d resent, expected %0d:%s",
                               monitor.grants[0].size(), Slow, expected.size(), seen));
    end
    foreach (expected[index]) begin
      if (index < monitor.grants[0].size() && monitor.grants[0][index] != expected[index]) begin
        mhn_log::error($sformatf("grant %0d went to %0d, expected %0d (order%s, expected %p)",
                                 index, monitor.grants[0][index], expected[index], seen, expected));
      end
    end

    // Core 10 uses a credit, and the next grant is its own
    while (mhn_log::cycle < monitor.grant_cycles[0][1] + SlowDelay + 300) env.wait_cycles(1);
    env.mems[0].hold_reads = 1'b0;
    while (monitor.grants[0].size() <= expected.size() && mhn_log::cycle < 200000) begin
      env.wait_cycles(1);
    end
    if (monitor.grants[0].size() > expected.size() &&
        monitor.grants[0][expected.size()] != Slow) begin
      mhn_log::error($sformatf("grant %0d went to %0d, expected %0d after its resend",
                               expected.size(), monitor.grants[0][expected.size()], Slow));
    end
    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    foreach (retried[index]) env.wait_done(retried[index], 40000);
    foreach (io_retried[index]) env.wait_io_done(io_retried[index], 40000);
    expect_count("CreditGrants", env.credit_grants[0], 11);
    finish_flows($sformatf("grant order%s", seen));
  endtask
endclass

// ----------------------------------------------------------------------------
// Fifteen owed credits each for the first core, the last core and the last
// I/O node
// ----------------------------------------------------------------------------

// Every tracker is held by a read miss, and nodes 0, 63 and 71 each send
// fifteen requests, the most that rule 9 allows, which are all refused.
// When memory is released, each node must get fifteen grants, the first
// three in node order from node 0, and every resend must be taken.
class test_flows_credit_max extends mhn_flow_test;
  localparam int PerNode = 15;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req reads    [$];
    mhn_core_req retried  [$];
    mhn_io_req   io_retried[$];
    int          nodes    [3];
    int          counts   [int];
    fixed_mesh(4);
    boot();
    monitor.start();
    fill_reads(0, NUM_TRK, 30, reads);
    env.wait_cycles(300);
    expect_count("RetryAcks before the trackers were full", env.retry_acks[0], 0);

    nodes = '{0, NUM_CORES - 1, NUM_REQ - 1};
    for (int index = 0; index < PerNode; index++) begin
      retried.push_back(env.cores[nodes[0]].queue_request(REQ_READ_SHARED, fresh_line(0)));
      retried.push_back(env.cores[nodes[1]].queue_request(REQ_READ_SHARED, fresh_line(0)));
      io_retried.push_back(env.ios[NUM_IO-1].queue_request(REQ_READ_ONCE, fresh_line(0)));
    end
    while (env.retry_acks[0] < 3 * PerNode && mhn_log::cycle < 100000) env.wait_cycles(1);
    expect_count("RetryAcks", env.retry_acks[0], 3 * PerNode);
    expect_count("CreditGrants with every tracker held", monitor.grants[0].size(), 0);

    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    foreach (retried[index]) env.wait_done(retried[index], 40000);
    foreach (io_retried[index]) env.wait_io_done(io_retried[index], 40000);
    for (int index = 0; index < monitor.grants[0].size(); index++) begin
      int node;
      node = monitor.grants[0][index];
      counts[node] = counts.exists(node) ? counts[node] + 1 : 1;
      if (index < 3 && node != nodes[index]) begin
        mhn_log::error($sformatf("grant %0d went to %0d, expected %0d", index, node,
                                 nodes[index]));
      end
    end
    foreach (nodes[index]) begin
      expect_count($sformatf("CreditGrants to %0d", nodes[index]),
                   counts.exists(nodes[index]) ? counts[nodes[index]] : 0, PerNode);
    end
    expect_count("CreditGrants", monitor.grants[0].size(), 3 * PerNode);
    finish_flows("fifteen owed credits each for nodes 0, 63 and 71");
  endtask
endclass

// ----------------------------------------------------------------------------
// A credited request that fails another field check
// ----------------------------------------------------------------------------

// Core 5 is granted a credit and resends its request with an address of the
// other slice. The request is refused, its reservation is returned, so the
// credit owed to core 6 is granted while every other tracker is still held,
// and core 5's credit is used up, so its next credited request fails the
// credit check.
class test_flows_credit_err extends mhn_flow_test;
  localparam int Writer = 20;
  localparam int Holder = 5;
  localparam int Waiter = 6;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req writeback;
    mhn_core_req reads    [$];
    mhn_core_req bad;
    mhn_core_req waiting;
    mhn_core_req spent;
    line_addr_t  line;
    req_flit_t   flit;
    int unsigned refused;
    int unsigned granted;
    fixed_mesh(4);
    boot();
    monitor.start();
    line = fresh_line(0);
    make_owned(Writer, line, 1'b1);
    env.wait_quiet();
    writeback = writeback_hold(Writer, line, 700);
    env.wait_done(writeback);
    fill_reads(0, NUM_TRK - 1, 30, reads);
    env.wait_cycles(300);

    bad = env.cores[Holder].queue_request(REQ_READ_SHARED, fresh_line(0));
    wait_until_retried(bad, "core 5's request");
    void'(env.cores[Holder].retry_queue[0].pop_front());
    waiting = env.cores[Waiter].queue_request(REQ_READ_SHARED, fresh_line(0));
    wait_until_retried(waiting, "core 6's request");

    // The freed tracker goes to core 5, which resends with a bad address
    while (env.cores[Holder].credits[0] == 0 && mhn_log::cycle < 100000) env.wait_cycles(1);
    env.cores[Holder].credits[0]--;
    flit          = '0;
    flit.tgt_id   = node_id_t'(HOME_NODE_BASE);
    flit.src_id   = node_id_t'(Holder);
    flit.txn_id   = txn_id_t'(bad.txn);
    flit.opcode   = REQ_READ_SHARED;
    flit.addr     = mhn_addr::pa_of(fresh_line(1));
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    env.xbar.send_req(flit);
    env.wait_done(bad);
    refused = bad.done_cycle;
    if (bad.err != ERR_NDERR) mhn_log::error($sformatf("bad credited resend ended with %s",
                                                       bad.err.name()));

    // The returned reservation is granted to core 6 while memory is held
    wait_grant(0, Waiter, 1, 400);
    granted = 0;
    for (int index = 0; index < monitor.grants[0].size(); index++) begin
      if (monitor.grants[0][index] == Waiter) granted = monitor.grant_cycles[0][index];
    end
    if (!env.mems[0].hold_reads) mhn_log::error("memory released before the check");

    // Core 5 holds no credit now
    flit          = '0;
    flit.tgt_id   = node_id_t'(HOME_NODE_BASE);
    flit.opcode   = REQ_READ_SHARED;
    flit.addr     = mhn_addr::pa_of(fresh_line(0));
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    spent = env.cores[Holder].issue_raw(flit);
    env.wait_done(spent);
    if (spent.err != ERR_NDERR) begin
      mhn_log::error($sformatf("credited request after the spent credit ended with %s",
                               spent.err.name()));
    end

    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    env.wait_done(waiting, 40000);
    finish_flows($sformatf("refused credited resend at %0d, its reservation granted to %0d at %0d",
                           refused, Waiter, granted));
  endtask
endclass

// ----------------------------------------------------------------------------
// A granted credit of a core that goes offline, and a grant before its RetryAck
// ----------------------------------------------------------------------------

// Core 7 is granted the freed tracker, but its resend is held in the mesh
// while software marks it offline. The reservation of its unused credit is
// returned, so core 9, owed a credit, is granted while every other tracker
// is still held, and the late resend of core 7 fails the offline check. The
// RetryAck of core 9 is held in the mesh, so its CreditGrant arrives first
// and must be kept.
class test_flows_offline_credit extends mhn_flow_test;
  localparam int Writer = 20;
  localparam int Leaver = 7;
  localparam int Waiter = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req writeback;
    mhn_core_req reads    [$];
    mhn_core_req leaving;
    mhn_core_req waiting;
    line_addr_t  line;
    int unsigned offline_cycle;
    int unsigned granted;
    fixed_mesh(4);
    boot();
    monitor.start();
    line = fresh_line(0);
    make_owned(Writer, line, 1'b1);
    env.wait_quiet();
    writeback = writeback_hold(Writer, line, 700);
    env.wait_done(writeback);
    fill_reads(0, NUM_TRK - 1, 30, reads);
    env.wait_cycles(300);

    leaving = env.cores[Leaver].queue_request(REQ_READ_SHARED, fresh_line(0));
    wait_until_retried(leaving, "core 7's request");
    env.xbar.add_rule(1'b0, Leaver, HOME_NODE_BASE, -1, 800, 1);
    env.xbar.add_rule(1'b0, HOME_NODE_BASE, Waiter, int'(RSP_RETRY_ACK), 1200, 1);
    waiting = env.cores[Waiter].queue_request(REQ_READ_SHARED, fresh_line(0));
    while (monitor.arrival(0, Waiter, waiting.txn) == 0 && mhn_log::cycle < 100000) begin
      env.wait_cycles(1);
    end

    // Core 7 gets the grant and resends; the resend is still in the mesh
    wait_grant(0, Leaver, 1, 2000);
    env.wait_cycles(20);
    env.cores[Leaver].go_offline();
    env.rule_check.offline[Leaver] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_OFFLINE_LO, 32'(1 << Leaver));
      env.model.set_offline(slice, Leaver, 1'b1);
    end
    offline_cycle = mhn_log::cycle;

    // The reservation goes to core 9 before its RetryAck reaches it
    wait_grant(0, Waiter, 1, 400);
    granted = 0;
    for (int index = 0; index < monitor.grants[0].size(); index++) begin
      if (monitor.grants[0][index] == Waiter) granted = monitor.grant_cycles[0][index];
    end
    if (!env.mems[0].hold_reads) mhn_log::error("memory released before the check");
    if (waiting.retried) mhn_log::error("core 9's RetryAck was not held behind its CreditGrant");
    env.wait_done(leaving);
    if (leaving.err != ERR_NDERR) begin
      mhn_log::error($sformatf("resend of an offline core ended with %s", leaving.err.name()));
    end

    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    env.wait_done(waiting, 40000);
    if (!waiting.retried || !waiting.credited) begin
      mhn_log::error("core 9 was not served on its credit");
    end
    finish_flows($sformatf("offline at %0d, unused credit's reservation granted to %0d at %0d",
                           offline_cycle, Waiter, granted));
  endtask
endclass

// ----------------------------------------------------------------------------
// CleanUnique after losing its copy, on every entry it can then find
// ----------------------------------------------------------------------------

// The CleanUnique of core 17 is held in the mesh while another request takes
// the line: an I/O WriteUniqueFull (INV), an I/O atomic (INV), a ReadUnique
// and a ReadShared of two other cores (SH2 without 17). Then the CleanUnique
// is refused with RetryAck and overtaken by a ReadUnique resent first (EX of
// another core), and last a back-invalidation snoop crosses it (INV). Every
// case must return CompData UC.
class test_flows_cu_lost extends mhn_flow_test;
  localparam int Upgrader = 17;
  localparam int Sharer = 3;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task held_upgrade(line_addr_t line, int delay, output mhn_core_req upgrade);
    make_shared(line, '{Upgrader, Sharer});
    env.xbar.add_rule(1'b0, Upgrader, -1, -1, delay, 1);
    upgrade = env.cores[Upgrader].queue_request(REQ_CLEAN_UNIQUE, line);
    env.wait_cycles(4);
  endtask

  function void expect_data(mhn_core_req upgrade, int source, string what);
    if (!upgrade.got_data) mhn_log::error($sformatf("%s: CleanUnique got no data", what));
    expect_grant(upgrade, ST_UC, source);
    expect_state(upgrade.line, $sformatf("EX(%0d)", Upgrader));
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req upgrade;
    mhn_core_req other;
    mhn_io_req   io_handle;
    mhn_core_req reads    [$];
    mhn_core_req writeback;
    boot();
    monitor.start();

    // INV after an I/O full-line write
    line = fresh_line(0);
    held_upgrade(line, 150, upgrade);
    io_request(1, REQ_WRITE_UNIQUE_FULL, line, io_handle);
    env.wait_done(upgrade);
    expect_data(upgrade, HOME_NODE_BASE, "INV after WriteUniqueFull");

    // INV after an I/O atomic
    line = fresh_line(1);
    held_upgrade(line, 200, upgrade);
    io_atomic(2, describe(REQ_ATOMIC_LOAD, AMO_ADD, 3, 16, edge_value(5, 8)), line, io_handle);
    env.wait_done(upgrade);
    expect_data(upgrade, HOME_NODE_BASE + 1, "INV after an atomic");

    // SH2 of two other cores
    line = fresh_line(0);
    held_upgrade(line, 800, upgrade);
    request(4, REQ_READ_UNIQUE, line, other);
    env.cores[4].store(line);
    request(5, REQ_READ_SHARED, line, other);
    expect_state(line, "SH2(4,5)");
    env.wait_done(upgrade);
    expect_data(upgrade, HOME_NODE_BASE, "SH2 without the requester");
    checkpoint();

    // Retried, and overtaken by a ReadUnique resent first
    no_backpressure();
    line = fresh_line(0);
    make_shared(line, '{Upgrader, Sharer});
    begin
      line_addr_t held;
      held = fresh_line(0);
      make_owned(20, held, 1'b1);
      env.wait_quiet();
      writeback = writeback_hold(20, held, 700);
      env.wait_done(writeback);
    end
    fill_reads(0, NUM_TRK - 1, 30, reads);
    env.wait_cycles(300);
    upgrade = env.cores[Upgrader].queue_request(REQ_CLEAN_UNIQUE, line);
    wait_until_retried(upgrade, "the CleanUnique");
    other = env.cores[4].queue_request(REQ_READ_UNIQUE, line);
    wait_until_retried(other, "the ReadUnique");
    while (env.cores[Upgrader].state_of(line) != CS_I && mhn_log::cycle < 100000) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(100);
    env.mems[0].hold_reads = 1'b0;
    foreach (reads[index]) env.wait_done(reads[index], 40000);
    env.wait_done(other, 40000);
    env.wait_done(upgrade, 40000);
    if (monitor.arrival(0, Upgrader, upgrade.txn) < monitor.arrival(0, 4, other.txn)) begin
      mhn_log::error("the CleanUnique resend was taken before the ReadUnique resend");
    end
    expect_data(upgrade, 4, "retried, behind a resent ReadUnique");
    checkpoint();
    finish_flows("CleanUnique after losing the copy returned data in every case");
  endtask
endclass

// ----------------------------------------------------------------------------
// CleanUnique crossing the back-invalidation of its line
// ----------------------------------------------------------------------------

// Every way of a set is SH2 and the victim directory is off. Each first
// sharer holds back its snoops, so the back-invalidation that a miss starts
// waits for it. That sharer then sends CleanUnique, still in SC, and only
// afterwards answers the snoop. The CleanUnique is served after the
// back-invalidation, finds INV and gets CompData UC from memory.
class test_flows_cu_binv extends mhn_flow_test;
  localparam int FirstSharer = 1;
  localparam int SecondSharer = 20;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines  [$];
    line_addr_t  target;
    mhn_core_req miss;
    mhn_core_req upgrade;
    int          set;
    int          holder;
    boot();
    monitor.start();
    set_victim_enable(0, 1'b0);
    set = $urandom_range(NUM_SETS - 1, 0);
    for (int way = 0; way < NUM_WAYS; way++) begin
      lines.push_back(fresh_line(0, set));
      make_shared(lines[way], '{FirstSharer + way, SecondSharer + way});
    end
    env.wait_quiet();
    foreach (lines[way]) env.cores[FirstSharer+way].hold_snoops(lines[way]);

    miss = env.cores[50].queue_request(REQ_READ_UNIQUE, fresh_line(0, set));
    wait_binv_starts(0, 1);
    target = env.model.last_binv_line[0];
    holder = -1;
    foreach (lines[way]) if (lines[way] == target) holder = FirstSharer + way;
    if (holder < 0) mhn_log::fatal("the back-invalidated line is not one of the set");
    if (env.cores[holder].state_of(target) != CS_S) begin
      mhn_log::error("the holder lost its copy early");
    end

    upgrade = env.cores[holder].queue_request(REQ_CLEAN_UNIQUE, target);
    while (upgrade.issue_cycle == 0 || monitor.arrival(0, holder, upgrade.txn) == 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle > 200000) mhn_log::fatal("the CleanUnique was not taken");
    end
    env.wait_cycles(100);
    if (upgrade.done) mhn_log::error("the CleanUnique completed during the back-invalidation");
    foreach (lines[way]) env.cores[FirstSharer+way].release_snoops(lines[way]);
    env.wait_done(upgrade);
    env.wait_done(miss);
    if (upgrade.retried) mhn_log::error("the CleanUnique was retried; the crossing was not tested");
    if (!upgrade.got_data) begin
      mhn_log::error("the CleanUnique after the back-invalidation got no data");
    end
    expect_grant(upgrade, ST_UC, HOME_NODE_BASE);
    expect_state(target, $sformatf("EX(%0d)", holder));
    finish_flows($sformatf("CleanUnique of core %0d crossed the back-invalidation of %s", holder,
                           mhn_addr::str(target)));
  endtask
endclass

// ----------------------------------------------------------------------------
// Comp and CompData held for a late SnpInvalidate answer
// ----------------------------------------------------------------------------

// A ReadUnique of SH2, a CleanUnique of SH2 that lists the requester and a
// MakeUnique of SH3 each send SnpInvalidate, and one sharer's SnpResp is held
// in the mesh while memory answers at once. The CompData or Comp must leave
// the slice only after that answer is in.
class test_flows_late_answer extends mhn_flow_test;
  localparam int Hold = 300;
  localparam int Late = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e     opcodes[3];
    mhn_core_req handle;
    fixed_mesh(2);
    env.cfg.mem_latency_min = 2;
    env.cfg.mem_latency_max = 4;
    boot();
    monitor.start();
    opcodes = '{REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    foreach (opcodes[index]) begin
      line_addr_t  line;
      int          slice;
      int          requester;
      slice     = index % 2;
      line      = fresh_line(slice);
      requester = opcodes[index] == REQ_CLEAN_UNIQUE ? 17 : 30;
      if (opcodes[index] == REQ_MAKE_UNIQUE) make_shared(line, '{3, Late, 17});
      else make_shared(line, '{17, Late});
      env.wait_quiet();
      env.xbar.add_rule(1'b0, Late, HOME_NODE_BASE + slice, int'(RSP_SNP_RESP), Hold, 1);
      request(requester, opcodes[index], line, handle);
      if (handle.done_cycle < monitor.last_answer[slice][line]) begin
        mhn_log::error($sformatf("%s completed at %0d, before the late answer at %0d",
                                 opcodes[index].name(), handle.done_cycle,
                                 monitor.last_answer[slice][line]));
      end
      if (handle.done_cycle - handle.issue_cycle < Hold) begin
        mhn_log::error($sformatf("%s took %0d cycles with an answer held %0d",
                                 opcodes[index].name(), handle.done_cycle - handle.issue_cycle,
                                 Hold));
      end
      expect_grant(handle, ST_UC);
      expect_state(line, $sformatf("EX(%0d)", requester));
    end
    finish_flows("CompData and Comp after a SnpResp held for 300 cycles");
  endtask
endclass

// ----------------------------------------------------------------------------
// The request after an atomic is served while the atomic's CompData waits
// ----------------------------------------------------------------------------

// An I/O AtomicLoad takes a shared line while DAT out of the slice is held
// not ready, so its CompData cannot leave. The atomic completes when its
// CompData is handed to the data buffer, after the BRESP of its write, so a
// MakeUnique of the line sent after that write is served and gets its Comp
// during the hold. The CompData then leaves with the old value that the line
// held before the atomic, memory holds the atomic's result when the
// MakeUnique is sent, and the line ends EX of the MakeUnique's core with the
// value that core stored.
class test_flows_atomic_final extends mhn_flow_test;
  localparam int Hold = 400;
  localparam int Maker = 38;
  localparam int Offset = 8;
  localparam int Size = 3;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    amo_desc_t   amo;
    line_data_t  start_value;
    line_data_t  result;
    amo_value_t  old;
    mhn_io_req   atomic;
    mhn_core_req maker;
    int unsigned opened;
    int          earlier;
    fixed_mesh(4);
    boot();
    monitor.start();
    line = fresh_line(0);
    make_shared(line, '{35, 37});
    env.wait_quiet();
    start_value = env.sb.latest(line);
    amo = describe(REQ_ATOMIC_LOAD, AMO_ADD, Size, Offset, edge_value(5, 8));
    old = mhn_amo_ref::extract(start_value, Offset, mhn_amo_ref::bytes_of(Size));
    result = mhn_amo_ref::new_line(amo, start_value);
    earlier = env.mems[0].bresps_of(line);
    env.dat_out_hold[0] = 1'b1;
    atomic = env.ios[0].queue_atomic(amo, line);
    while (env.mems[0].bresps_of(line) == earlier && mhn_log::cycle < 100000) env.wait_cycles(1);
    env.wait_cycles(20);
    if (env.mems[0].peek(line) != result) begin
      mhn_log::error("memory does not hold the AtomicLoad's result after its BRESP");
    end

    // Served during the hold
    maker = env.cores[Maker].queue_request(REQ_MAKE_UNIQUE, line);
    env.wait_cycles(Hold);
    if (atomic.done) mhn_log::error("AtomicLoad done while DAT out was held");
    if (!maker.done) begin
      mhn_log::error($sformatf("MakeUnique not served in %0d cycles behind the held CompData",
                               Hold));
    end else begin
      expect_grant(maker, ST_UC);
    end

    // The CompData leaves with the old value
    opened = mhn_log::cycle;
    env.dat_out_hold[0] = 1'b0;
    env.wait_io_done(atomic);
    env.wait_done(maker);
    if (atomic.err != ERR_OK || atomic.old_value != old) begin
      mhn_log::error($sformatf("AtomicLoad returned %h err %s, expected %h", atomic.old_value,
                               atomic.err.name(), old));
    end
    if (env.cores[Maker].state_of(line) != CS_M) begin
      mhn_log::error($sformatf("core %0d holds the line in %s, expected CS_M", Maker,
                               env.cores[Maker].state_of(line).name()));
    end
    expect_state(line, $sformatf("EX(%0d)", Maker));
    if (env.model.finals_overtaken == 0) begin
      mhn_log::error("the model saw no response overtake the AtomicLoad's CompData");
    end
    finish_flows($sformatf("MakeUnique done at %0d, AtomicLoad done %0d cycles after DAT out opened",
                           maker.done_cycle, int'(atomic.done_cycle) - int'(opened)));
  endtask
endclass

// ----------------------------------------------------------------------------
// Requests crossing a pending writeback, and the state of its data
// ----------------------------------------------------------------------------

// Core 9 owns the line dirty and its WriteBackFull is held in the mesh while
// another request snoops it: a WriteUniquePtl (SnpUnique), a WriteUniqueFull
// (SnpInvalidate), an I/O atomic and a core atomic (SnpUnique), and a
// ReadShared then a ReadUnique (SnpSharedFwd, then SnpInvalidate to a pending
// line already in SC). The writeback then carries state I and is not
// written. Then CopyBackWrData in SD is written and in UC is not, a ReadOnce
// of a dirty owner writes nothing, and forwarded reads read no memory.
class test_flows_wb_cross extends mhn_flow_test;
  localparam int Owner = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  typedef enum int {
    CROSS_WRITE_PTL,
    CROSS_WRITE_FULL,
    CROSS_IO_ATOMIC,
    CROSS_CORE_ATOMIC,
    CROSS_TWO_SNOOPS
  } cross_e;

  task run();
    string outcome;
    boot();
    monitor.start();
    outcome = "";
    for (int index = 0; index <= int'(CROSS_TWO_SNOOPS); index++) begin
      cross_e      crossing;
      line_addr_t  line;
      mhn_core_req writeback;
      mhn_core_req handle;
      mhn_io_req   io_handle;
      int          earlier;
      crossing  = cross_e'(index);
      line   = fresh_line(index % 2);
      make_owned(Owner, line, 1'b1);
      env.wait_quiet();
      earlier = writes(line);
      env.xbar.add_rule(1'b0, Owner, -1, -1, crossing == CROSS_TWO_SNOOPS ? 600 : 80, 1);
      writeback = env.cores[Owner].queue_request(REQ_WRITE_BACK_FULL, line);
      env.wait_cycles(4);
      case (crossing)
        CROSS_WRITE_PTL: io_request(index, REQ_WRITE_UNIQUE_PTL, line, io_handle);
        CROSS_WRITE_FULL: io_request(index, REQ_WRITE_UNIQUE_FULL, line, io_handle);
        CROSS_IO_ATOMIC:
        io_atomic(index, describe(REQ_ATOMIC_LOAD, AMO_UMAX, 2, 12, edge_value(5, 4)), line,
                  io_handle);
        CROSS_CORE_ATOMIC: begin
          handle = env.cores[5].queue_atomic(describe(REQ_ATOMIC_COMPARE, AMO_ADD, 3, 16,
                                                      mhn_amo_ref::extract(env.sb.latest(line),
                                                                           16, 8),
                                                      edge_value(5, 8)), line);
          env.wait_done(handle);
        end
        default: begin
          request(17, REQ_READ_SHARED, line, handle);
          expect_grant(handle, ST_SC, Owner);
          request(18, REQ_READ_UNIQUE, line, handle);
          expect_grant(handle, ST_UC, HOME_NODE_BASE + index % 2);
        end
      endcase
      env.wait_done(writeback);
      env.wait_quiet();
      if (writeback.wb_resp != ST_I) begin
        mhn_log::error($sformatf("%s: pending writeback left in %s", crossing.name(),
                                 writeback.wb_resp.name()));
      end
      if (crossing inside {CROSS_WRITE_PTL, CROSS_WRITE_FULL, CROSS_TWO_SNOOPS}) begin
        expect_count($sformatf("%s: memory writes", crossing.name()), writes(line) - earlier, 1);
      end
      expect_state(line, crossing == CROSS_TWO_SNOOPS ? "EX(18)" : "INV");
      outcome = {outcome, " ", crossing.name()};
    end
    checkpoint();

    // CopyBackWrData in SD is dirty and written, in UC clean and not written
    begin
      line_addr_t  line;
      mhn_core_req writeback;
      int          earlier;
      line = fresh_line(0);
      make_owned(Owner, line, 1'b1);
      env.wait_quiet();
      earlier = writes(line);
      writeback = env.cores[Owner].queue_request(REQ_WRITE_BACK_FULL, line);
      while (writeback.issue_cycle == 0) env.wait_cycles(1);
      writeback.wb_resp = cstate_e'(3'd4);
      env.wait_done(writeback);
      env.wait_quiet();
      expect_count("CopyBackWrData SD: memory writes", writes(line) - earlier, 1);
      expect_state(line, "INV");

      line = fresh_line(1);
      make_owned(Owner, line, 1'b0);
      env.wait_quiet();
      earlier = writes(line);
      request(Owner, REQ_WRITE_BACK_FULL, line, writeback);
      env.wait_quiet();
      expect_count("CopyBackWrData UC: memory writes", writes(line) - earlier, 0);
      expect_state(line, "INV");
    end

    // SnpOnce of a dirty owner: data to the reader, nothing to memory
    begin
      line_addr_t line;
      mhn_io_req  snapshot;
      int         earlier;
      line = fresh_line(0);
      make_owned(Owner, line, 1'b1);
      env.wait_quiet();
      earlier = writes(line);
      io_request(3, REQ_READ_ONCE, line, snapshot);
      env.wait_quiet();
      expect_count("ReadOnce of a dirty owner: memory writes", writes(line) - earlier, 0);
      if (env.cores[Owner].state_of(line) != CS_M) mhn_log::error("the owner left UD on SnpOnce");
      if (snapshot.data != env.sb.latest(line)) mhn_log::error("ReadOnce missed the dirty data");
      expect_state(line, $sformatf("EX(%0d)", Owner));
    end

    // Forwarded reads of a clean owner read no memory
    begin
      line_addr_t  line;
      mhn_core_req handle;
      int          earlier;
      line = fresh_line(1);
      make_owned(Owner, line, 1'b0);
      env.wait_quiet();
      earlier = reads(line);
      request(30, REQ_READ_SHARED, line, handle);
      expect_grant(handle, ST_SC, Owner);
      request(31, REQ_READ_UNIQUE, line, handle);
      request(32, REQ_READ_UNIQUE, line, handle);
      expect_grant(handle, ST_UC, 31);
      env.wait_quiet();
      expect_count("forwarded reads: memory reads", reads(line) - earlier, 1);
    end
    finish_flows($sformatf("writebacks crossed by%s", outcome));
  endtask
endclass

// ----------------------------------------------------------------------------
// Snoop answers that the core model never gives
// ----------------------------------------------------------------------------

// The owner answers in the other legal way: SnpSharedFwd with final state I,
// from UC and from UD; SnpUnique of a clean line with its data, for an
// atomic and for a WriteUniquePtl; SnpOnce of a clean line with SnpResp.
class test_flows_snoop_options extends mhn_flow_test;
  localparam int Owner = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Forwards SC to the reader and keeps no copy
  task answer_fwd_to_i(line_addr_t line, bit dirty);
    snp_flit_t  flit;
    line_data_t data;
    take_snoop(Owner, line, flit);
    data = env.cores[Owner].lines[line].data;
    if (flit.opcode != SNP_SHARED_FWD) mhn_log::error($sformatf("%s, expected SnpSharedFwd",
                                                                flit.opcode.name()));
    env.cores[Owner].send_line(flit.fwd_nid, flit.fwd_txn_id, DAT_COMP_DATA, ST_SC, 1'b0,
                               flit.txn_id, data);
    if (dirty) begin
      env.cores[Owner].send_line(flit.src_id, flit.txn_id, DAT_SNP_RESP_DATA_FWDED, ST_I, 1'b1, 0,
                                 data);
    end else begin
      env.cores[Owner].send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP_FWDED, ST_I, 1'b0);
    end
    env.cores[Owner].drop_line(line);
  endtask

  // Clean data to SnpUnique
  task answer_unique_clean(line_addr_t line);
    snp_flit_t flit;
    take_snoop(Owner, line, flit);
    if (flit.opcode != SNP_UNIQUE) mhn_log::error($sformatf("%s, expected SnpUnique",
                                                            flit.opcode.name()));
    env.cores[Owner].send_line(flit.src_id, flit.txn_id, DAT_SNP_RESP_DATA, ST_I, 1'b0, 0,
                               env.cores[Owner].lines[line].data);
    env.cores[Owner].drop_line(line);
  endtask

  task run();
    line_addr_t  line;
    mhn_core_req handle;
    mhn_io_req   io_handle;
    int          earlier;
    snp_flit_t   flit;
    boot();
    monitor.start();

    // SnpSharedFwd from UC, and from UD, answered with final state I
    for (int dirty = 0; dirty < 2; dirty++) begin
      line = fresh_line(dirty);
      make_owned(Owner, line, dirty[0]);
      env.wait_quiet();
      earlier = writes(line);
      env.cores[Owner].hold_snoops(line);
      handle = env.cores[17].queue_request(REQ_READ_SHARED, line);
      answer_fwd_to_i(line, dirty[0]);
      env.wait_done(handle);
      expect_grant(handle, ST_SC, Owner);
      env.wait_quiet();
      expect_state(line, $sformatf("SH2(%0d,17)", Owner));
      expect_count("SnpRespDataFwded I: memory writes", writes(line) - earlier, dirty);
      request(18, REQ_READ_UNIQUE, line, handle);
      expect_grant(handle, ST_UC, HOME_NODE_BASE + dirty);
    end

    // SnpUnique of a clean owner answered with data, for an atomic
    line = fresh_line(0);
    make_owned(Owner, line, 1'b0);
    env.wait_quiet();
    env.cores[Owner].hold_snoops(line);
    io_handle = env.ios[0].queue_atomic(describe(REQ_ATOMIC_LOAD, AMO_SMAX, 3, 40,
                                                 edge_value(5, 8)), line);
    answer_unique_clean(line);
    env.wait_io_done(io_handle);
    if (io_handle.err != ERR_OK) mhn_log::error("atomic on clean snoop data failed");
    expect_state(line, "INV");

    // and for a WriteUniquePtl
    line = fresh_line(1);
    make_owned(Owner, line, 1'b0);
    env.wait_quiet();
    env.cores[Owner].hold_snoops(line);
    io_handle = env.ios[1].queue_request(REQ_WRITE_UNIQUE_PTL, line);
    answer_unique_clean(line);
    env.wait_io_done(io_handle);
    if (io_handle.err != ERR_OK) mhn_log::error("WriteUniquePtl on clean snoop data failed");
    expect_state(line, "INV");

    // SnpOnce of a clean owner answered SnpResp, the owner keeps UC
    line = fresh_line(0);
    make_owned(Owner, line, 1'b0);
    env.wait_quiet();
    earlier = reads(line);
    env.cores[Owner].hold_snoops(line);
    io_handle = env.ios[2].queue_request(REQ_READ_ONCE, line);
    take_snoop(Owner, line, flit);
    env.cores[Owner].send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_UC, 1'b0);
    env.wait_io_done(io_handle);
    env.wait_quiet();
    expect_count("ReadOnce after SnpResp: memory reads", reads(line) - earlier, 1);
    if (io_handle.data != env.sb.latest(line)) mhn_log::error("ReadOnce data is not the line");
    expect_state(line, $sformatf("EX(%0d)", Owner));
    finish_flows({"optional snoop answers: SnpSharedFwd to I, clean SnpUnique data, ",
                  "SnpOnce SnpResp"});
  endtask
endclass

// ----------------------------------------------------------------------------
// Several requests of one I/O node to one line, and atomics from many nodes
// ----------------------------------------------------------------------------

// I/O node 64 sends partial and full writes, ReadOnces and an atomic to one
// line at once, with a core read among them and the line held dirty by core
// 9. Each ReadOnce must return exactly the line after the requests taken
// before it. Then sixteen requesters add to one word of a line held dirty by
// another core, and an atomic on SH3 with one late snoop answer must read
// memory only after that answer.
class test_flows_io_order extends mhn_flow_test;
  localparam int Owner = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_io_req   burst  [$];
    mhn_core_req reader;
    mhn_io_req   ordered[$];
    line_data_t  value;
    int          onces;
    boot();
    monitor.start();

    line = fresh_line(0);
    make_owned(Owner, line, 1'b1);
    env.wait_quiet();
    value = env.sb.latest(line);
    burst.push_back(env.ios[0].queue_request(REQ_WRITE_UNIQUE_PTL, line));
    burst.push_back(env.ios[0].queue_request(REQ_READ_ONCE, line));
    burst.push_back(env.ios[0].queue_request(REQ_WRITE_UNIQUE_FULL, line));
    burst.push_back(env.ios[0].queue_request(REQ_READ_ONCE, line));
    burst.push_back(env.ios[0].queue_atomic(describe(REQ_ATOMIC_LOAD, AMO_ADD, 3, 8,
                                                     edge_value(5, 8)), line));
    burst.push_back(env.ios[0].queue_request(REQ_READ_ONCE, line));
    burst.push_back(env.ios[0].queue_request(REQ_WRITE_UNIQUE_PTL, line));
    burst.push_back(env.ios[0].queue_request(REQ_READ_ONCE, line));
    env.wait_cycles(3);
    reader = env.cores[12].queue_request(REQ_READ_SHARED, line);
    foreach (burst[index]) env.wait_io_done(burst[index]);
    env.wait_done(reader);

    // Replay in the order of the REQ handshakes
    foreach (burst[index]) begin
      int position;
      position = 0;
      while (position < ordered.size() &&
             monitor.arrival(0, NUM_CORES, ordered[position].txn) <
             monitor.arrival(0, NUM_CORES, burst[index].txn)) begin
        position++;
      end
      ordered.insert(position, burst[index]);
    end
    onces = 0;
    foreach (ordered[index]) begin
      mhn_io_req request;
      request = ordered[index];
      case (request.opcode)
        REQ_READ_ONCE: begin
          onces++;
          if (request.data != value) begin
            mhn_log::error($sformatf({"ReadOnce txn %0d taken at %0d is not the line after ",
                                      "the requests before it"},
                                     request.txn, monitor.arrival(0, NUM_CORES, request.txn)));
          end
        end
        REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
          for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
            if (request.wr_be[byte_index]) begin
              value[byte_index*8+:8] = request.wr_data[byte_index*8+:8];
            end
          end
        end
        default: value = mhn_amo_ref::new_line(request.amo, value);
      endcase
    end
    checkpoint();

    // Sixteen requesters add to one word of a line owned dirty by core 9
    begin
      mhn_io_req   io_adds  [$];
      mhn_core_req core_adds[$];
      amo_value_t  total;
      amo_value_t  start;
      line = fresh_line(1);
      make_owned(Owner, line, 1'b1);
      env.wait_quiet();
      start = mhn_amo_ref::extract(env.sb.latest(line), 24, 8);
      total = start;
      for (int index = 0; index < NUM_IO; index++) begin
        amo_value_t operand;
        operand = amo_value_t'({$urandom(), $urandom()});
        total   = (total + operand) & mhn_amo_ref::mask_of(8);
        io_adds.push_back(env.ios[index].queue_atomic(describe(REQ_ATOMIC_LOAD, AMO_ADD, 3, 24,
                                                               operand), line));
        operand = amo_value_t'({$urandom(), $urandom()});
        total   = (total + operand) & mhn_amo_ref::mask_of(8);
        core_adds.push_back(env.cores[40+index].queue_atomic(describe(
                            index % 2 ? REQ_ATOMIC_STORE : REQ_ATOMIC_LOAD, AMO_ADD, 3, 24,
                            operand), line));
      end
      foreach (io_adds[index]) env.wait_io_done(io_adds[index]);
      foreach (core_adds[index]) env.wait_done(core_adds[index]);
      env.wait_quiet();
      if (mhn_amo_ref::extract(env.mems[1].peek(line), 24, 8) != total) begin
        mhn_log::error($sformatf("sixteen adds left %h in memory, expected %h",
                                 mhn_amo_ref::extract(env.mems[1].peek(line), 24, 8), total));
      end
    end

    // The memory read of an atomic on a shared line follows the last answer
    begin
      mhn_io_req   atomic;
      int unsigned answer;
      line = fresh_line(0);
      make_shared(line, '{33, 34, 35});
      env.wait_quiet();
      env.xbar.add_rule(1'b0, 34, HOME_NODE_BASE, int'(RSP_SNP_RESP), 300, 1);
      atomic = env.ios[5].queue_atomic(describe(REQ_ATOMIC_STORE, AMO_EOR, 2, 4,
                                                edge_value(5, 4)), line);
      env.wait_io_done(atomic);
      answer = monitor.last_answer[0][line];
      if (reads(line) == 0 || monitor.ar_cycles[0][line][$] <= answer) begin
        mhn_log::error($sformatf("atomic on SH3: memory read at %0d, last snoop answer at %0d",
                                 reads(line) == 0 ? 0 : monitor.ar_cycles[0][line][$], answer));
      end
    end
    finish_flows($sformatf("%0d ReadOnces checked in handshake order, 16 adds on one word", onces));
  endtask
endclass

// ----------------------------------------------------------------------------
// Snoops of entries with offline cores
// ----------------------------------------------------------------------------

// A ReadUnique of a COARSE entry snoops every core of the marked groups but
// an offline one, a MakeUnique of SH3 skips an offline pointer, and a
// CleanUnique that finds EX of an offline owner is served from memory on
// its tracker index.
class test_flows_offline_snoops extends mhn_flow_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  // Marks a core offline at both slices at once, with requests in flight
  task offline_now(int core);
    line_addr_t held[$];
    foreach (env.cores[core].lines[line]) held.push_back(line);
    foreach (held[index]) env.cores[core].silent_drop(held[index]);
    env.cores[core].go_offline();
    env.rule_check.offline[core] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit [31:0] mask;
      bit [11:0] address;
      address = core < 32 ? REG_OFFLINE_LO : REG_OFFLINE_HI;
      read_reg(slice, address, mask);
      write_reg(slice, address, mask | 32'(1 << (core % 32)));
      env.model.set_offline(slice, core, 1'b1);
    end
  endtask

  task run();
    line_addr_t  line;
    mhn_core_req handle;
    mhn_core_req upgrade;
    int unsigned snoops_before;
    boot();
    monitor.start();

    // COARSE of groups 0 to 4; core 5 is covered by group 1 and offline
    line = fresh_line(0);
    make_shared(line, '{0, 4, 8, 12, 16});
    expect_state(line, "COARSE(001f)");
    env.wait_quiet();
    offline_now(5);
    snoops_before = env.snoops_sent[0];
    request(30, REQ_READ_UNIQUE, line, handle);
    expect_grant(handle, ST_UC, HOME_NODE_BASE);
    expect_count("snoops of COARSE(001f) with core 5 offline", env.snoops_sent[0] - snoops_before,
                 19);

    // SH3 with its middle pointer offline
    line = fresh_line(1);
    make_shared(line, '{20, 21, 22});
    env.wait_quiet();
    offline_now(21);
    snoops_before = env.snoops_sent[1];
    request(23, REQ_MAKE_UNIQUE, line, handle);
    expect_count("snoops of SH3 with one pointer offline", env.snoops_sent[1] - snoops_before, 2);
    expect_state(line, "EX(23)");

    // CleanUnique finding EX of an owner that went offline meanwhile
    line = fresh_line(0);
    make_shared(line, '{17, 3});
    env.wait_quiet();
    env.xbar.add_rule(1'b0, 17, -1, -1, 600, 1);
    upgrade = env.cores[17].queue_request(REQ_CLEAN_UNIQUE, line);
    env.wait_cycles(4);
    request(7, REQ_READ_UNIQUE, line, handle);
    offline_now(7);
    env.wait_done(upgrade);
    if (!upgrade.got_data) mhn_log::error("CleanUnique on EX of an offline owner got no data");
    expect_grant(upgrade, ST_UC, HOME_NODE_BASE);
    if (upgrade.dbid < 0 || upgrade.dbid >= NUM_TRK) begin
      mhn_log::error($sformatf("CleanUnique on EX of an offline owner: DBID %0d, not a tracker",
                               upgrade.dbid));
    end
    expect_state(line, "EX(17)");
    finish_flows("snoops skip offline cores of COARSE and SH3 entries, offline owner bypassed");
  endtask
endclass

// ----------------------------------------------------------------------------
// Reads of a core that dropped its copy and is still listed
// ----------------------------------------------------------------------------

// A core drops a line without an Evict and reads it again. On EX of itself
// ReadShared, ReadUnique and MakeUnique send no snoop and leave EX of the
// core. A listed sharer of SH2 and a core of a marked COARSE group leave
// the entry as it was with ReadShared. Last, a core in UC sends CleanUnique,
// which rule 7 does not allow, and the slice answers as its table gives for
// EX of the requester: Comp UC and no snoop.
class test_flows_own_drop extends mhn_flow_test;
  localparam int Self = 12;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e     opcodes[3];
    line_addr_t  line;
    mhn_core_req handle;
    int unsigned snoops;
    boot();
    monitor.start();
    opcodes = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE};
    foreach (opcodes[index]) begin
      line = fresh_line(index % 2);
      make_owned(Self, line, 1'b0);
      env.wait_quiet();
      env.cores[Self].silent_drop(line);
      snoops = env.snoops_sent[index % 2];
      request(Self, opcodes[index], line, handle);
      expect_grant(handle, ST_UC,
                   opcodes[index] == REQ_MAKE_UNIQUE ? -1 : HOME_NODE_BASE + index % 2);
      expect_count($sformatf("%s on EX of the requester: snoops", opcodes[index].name()),
                   env.snoops_sent[index % 2] - snoops, 0);
      expect_state(line, $sformatf("EX(%0d)", Self));
    end

    line = fresh_line(0);
    make_shared(line, '{Self, 13});
    env.wait_quiet();
    env.cores[Self].silent_drop(line);
    request(Self, REQ_READ_SHARED, line, handle);
    expect_grant(handle, ST_SC, HOME_NODE_BASE);
    expect_state(line, $sformatf("SH2(%0d,13)", Self));

    line = fresh_line(1);
    make_shared(line, '{0, Self, 20, 40});
    env.wait_quiet();
    env.cores[Self].silent_drop(line);
    request(Self, REQ_READ_SHARED, line, handle);
    request(14, REQ_READ_SHARED, line, handle);
    expect_state(line, "COARSE(0429)");

    // CleanUnique on EX of the requester
    line = fresh_line(0);
    make_owned(Self, line, 1'b0);
    env.wait_quiet();
    snoops = env.snoops_sent[0];
    handle = env.cores[Self].queue_request(REQ_CLEAN_UNIQUE, line);
    while (handle.issue_cycle == 0) env.wait_cycles(1);
    handle.no_copy = 1'b1;
    env.wait_done(handle);
    if (handle.got_data) mhn_log::error("CleanUnique on EX of the requester got CompData");
    expect_grant(handle, ST_UC);
    expect_count("CleanUnique on EX of the requester: snoops", env.snoops_sent[0] - snoops, 0);
    expect_state(line, $sformatf("EX(%0d)", Self));
    finish_flows("reads of a core still listed after a silent drop, CleanUnique on EX(r)");
  endtask
endclass

// ----------------------------------------------------------------------------
// Random mix of every request type on a few lines
// ----------------------------------------------------------------------------

// Every core and I/O request type on a small pool, with the port checks of
// the flow monitor. The contention of many requesters on few lines fills
// the trackers with waiting requests, so retries and credits mix in.
class test_flows_mix extends test_random;
  mhn_flow_monitor monitor;

  function new(mhn_env env);
    super.new(env);
    monitor = new(env);
  endfunction

  task run();
    monitor.start();
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    for (int phase = 0; phase < 2; phase++) begin
      env.start_random(env.cfg.requests_per_core / 2);
      env.wait_quiet();
      checkpoint();
    end
    env.finish($sformatf({"flows mix: %0d lines, I/O share %0d%%, atomics %0d%%, ",
                          "max request age %0d; %s"},
                         env.pool.size(), env.cfg.io_share_pct, env.cfg.atomic_pct,
                         env.max_request_age, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_flows_test_create(string name, mhn_env env);
  test_flows_trackers       trackers_test;
  test_flows_credit_rr      credit_rr_test;
  test_flows_credit_err     credit_err_test;
  test_flows_cu_lost        cu_lost_test;
  test_flows_cu_binv        cu_binv_test;
  test_flows_wb_cross       wb_cross_test;
  test_flows_snoop_options  snoop_options_test;
  test_flows_io_order       io_order_test;
  test_flows_offline_snoops offline_snoops_test;
  test_flows_own_drop       own_drop_test;
  test_flows_atomic_final   atomic_final_test;
  test_flows_credit_max     credit_max_test;
  test_flows_late_answer    late_answer_test;
  test_flows_offline_credit offline_credit_test;
  test_flows_mix            mix_test;
  case (name)
    "flows_trackers": begin
      trackers_test = new(env);
      return trackers_test;
    end
    "flows_credit_rr": begin
      credit_rr_test = new(env);
      return credit_rr_test;
    end
    "flows_credit_err": begin
      credit_err_test = new(env);
      return credit_err_test;
    end
    "flows_cu_lost": begin
      cu_lost_test = new(env);
      return cu_lost_test;
    end
    "flows_cu_binv": begin
      cu_binv_test = new(env);
      return cu_binv_test;
    end
    "flows_wb_cross": begin
      wb_cross_test = new(env);
      return wb_cross_test;
    end
    "flows_snoop_options": begin
      snoop_options_test = new(env);
      return snoop_options_test;
    end
    "flows_io_order": begin
      io_order_test = new(env);
      return io_order_test;
    end
    "flows_offline_snoops": begin
      offline_snoops_test = new(env);
      return offline_snoops_test;
    end
    "flows_own_drop": begin
      own_drop_test = new(env);
      return own_drop_test;
    end
    "flows_offline_credit": begin
      offline_credit_test = new(env);
      return offline_credit_test;
    end
    "flows_late_answer": begin
      late_answer_test = new(env);
      return late_answer_test;
    end
    "flows_credit_max": begin
      credit_max_test = new(env);
      return credit_max_test;
    end
    "flows_atomic_final": begin
      atomic_final_test = new(env);
      return atomic_final_test;
    end
    "flows_mix": begin
      mix_test = new(env);
      return mix_test;
    end
    default: return null;
  endcase
endfunction
