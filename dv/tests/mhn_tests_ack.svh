// ============================================================================
// mhn_tests_ack.svh  CompAck table tests
// ============================================================================

localparam int ACK_DBID_LAST = ACK_DBID_BASE + NUM_ACK - 1;

function automatic bit dbid_in_table(int dbid);
  return dbid >= ACK_DBID_BASE && dbid <= ACK_DBID_LAST;
endfunction

// ----------------------------------------------------------------------------
// A1: every way of a set locked by reads that hand over, a 17th miss parks
// ----------------------------------------------------------------------------

// Each of the 16 lines is first left SH1 by another core, so that the
// ReadUnique that locks its way holds its memory data in a buffer line and
// hands over with CompData from the buffer.
class test_a1_lock_drop_wake extends mhn_test;
  localparam int Limit = 20000;
  localparam int FirstReader = 20;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines       [$];
    mhn_core_req readers     [$];
    mhn_core_req parked;
    mhn_core_req handle;
    int          set;
    int          ack_delay;
    int          handed_over;
    ack_delay = 0;
    void'($value$plusargs("ack_delay=%d", ack_delay));
    no_backpressure();
    boot();
    write_reg(0, REG_CTRL, 32'h0);
    set = $urandom_range(NUM_SETS - 1);
    for (int way = 0; way < NUM_WAYS; way++) begin
      lines.push_back(fresh_line(0, set));
      request(way, REQ_READ_SHARED, lines[way], handle);
      request(way == 0 ? 1 : 0, REQ_READ_SHARED, lines[way], handle);
      request(way == 0 ? 1 : 0, REQ_EVICT, lines[way], handle);
    end

    // Memory is held, so all 16 ReadUniques keep their ways locked at once
    env.mems[0].hold_reads = 1'b1;
    foreach (lines[way]) begin
      readers.push_back(env.cores[FirstReader+way].queue_request(REQ_READ_UNIQUE, lines[way]));
    end
    env.wait_cycles(400);
    parked = env.cores[FirstReader+NUM_WAYS].queue_request(REQ_READ_SHARED, fresh_line(0, set));
    env.wait_cycles(300);
    if (parked.done) mhn_log::error("the 17th miss completed while every way was locked");
    if (ack_delay > 0) begin
      env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE, int'(RSP_COMP_ACK), ack_delay, NUM_WAYS);
    end
    env.mems[0].hold_reads = 1'b0;

    handed_over = 0;
    foreach (readers[way]) begin
      env.wait_done(readers[way], Limit);
      if (dbid_in_table(readers[way].dbid)) handed_over++;
    end
    env.wait_done(parked, Limit);
    if (handed_over != NUM_WAYS) begin
      mhn_log::error($sformatf("%0d of %0d ReadUniques handed over", handed_over, NUM_WAYS));
    end
    checkpoint();
    env.finish($sformatf(
               "A1: %0d of %0d reads handed over, 17th miss done %0d cycles after issue, CompAck held back %0d cycles",
               handed_over,
               readers.size(),
               parked.done_cycle - parked.issue_cycle,
               ack_delay
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Table full: MakeUniques beyond the table keep the tracker index as DBID
// ----------------------------------------------------------------------------

class test_ack_table_full extends mhn_test;
  localparam int Extra = 8;
  localparam int AckDelay = 1500;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req first_round     [$];
    mhn_core_req second_round    [$];
    int          in_table;
    int          fallback;
    int          second_in_table;
    no_backpressure();
    boot();

    // Every CompAck of the first round is held back, so the table fills. A
    // MakeUnique is answered with a Comp, which hands over with or without the
    // streamed memory path.
    env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE, int'(RSP_COMP_ACK), AckDelay, NUM_ACK + Extra);
    for (int index = 0; index < NUM_ACK + Extra; index++) begin
      first_round.push_back(env.cores[index].queue_request(REQ_MAKE_UNIQUE, fresh_line(0)));
    end
    in_table = 0;
    fallback = 0;
    foreach (first_round[index]) begin
      env.wait_done(first_round[index], 2 * AckDelay);
      if (dbid_in_table(first_round[index].dbid)) in_table++;
      else if (first_round[index].dbid < NUM_TRK) fallback++;
      else mhn_log::error($sformatf("read %0d got DBID %0d", index, first_round[index].dbid));
    end
    if (in_table != NUM_ACK || fallback != Extra) begin
      mhn_log::error($sformatf(
                     "%0d reads in the table and %0d on their tracker, expected %0d and %0d",
                     in_table,
                     fallback,
                     NUM_ACK,
                     Extra
                     ));
    end
    env.wait_quiet();

    // Every entry is free again once the CompAcks are in
    for (int index = 0; index < NUM_ACK; index++) begin
      second_round.push_back(env.cores[index].queue_request(REQ_MAKE_UNIQUE, fresh_line(0)));
    end
    second_in_table = 0;
    foreach (second_round[index]) begin
      env.wait_done(second_round[index]);
      if (dbid_in_table(second_round[index].dbid)) second_in_table++;
    end
    if (second_in_table != NUM_ACK) begin
      mhn_log::error(
          $sformatf(
          "%0d of %0d reads found an entry after the table drained", second_in_table, NUM_ACK));
    end
    checkpoint();
    env.finish($sformatf(
               "table full: %0d in the table, %0d on the tracker index, %0d in the table afterwards",
               in_table,
               fallback,
               second_in_table
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A same-line request chained behind a CompAck entry
// ----------------------------------------------------------------------------

class test_ack_chain extends mhn_test;
  localparam int Owner = 5;
  localparam int Reader = 9;
  localparam int AckDelay = 400;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req owner_read;
    mhn_core_req chained;
    int unsigned ack_arrival;
    int unsigned snoops_before;
    no_backpressure();
    boot();
    line = fresh_line(0);

    env.xbar.add_rule(1'b0, Owner, HOME_NODE_BASE, int'(RSP_COMP_ACK), AckDelay, 1);
    owner_read = env.cores[Owner].queue_request(REQ_MAKE_UNIQUE, line);
    env.wait_done(owner_read);
    if (!dbid_in_table(owner_read.dbid)) begin
      mhn_log::error($sformatf("MakeUnique got DBID %0d, not a CompAck entry", owner_read.dbid));
    end
    ack_arrival = owner_read.done_cycle + AckDelay;
    snoops_before = env.cores[Owner].snoops;

    // The owner must not be snooped before its CompAck reaches home
    chained = env.cores[Reader].queue_request(REQ_READ_SHARED, line);
    while (mhn_log::cycle < ack_arrival) begin
      if (env.cores[Owner].snoops != snoops_before) begin
        mhn_log::error("the owner was snooped before its CompAck arrived");
        break;
      end
      env.wait_cycles(1);
    end
    env.wait_done(chained, 4000);
    if (chained.done_cycle < ack_arrival) begin
      mhn_log::error("the chained read completed before the CompAck of the entry");
    end
    expect_grant(chained, ST_SC, Owner);
    checkpoint();
    expect_state(line, $sformatf("SH2(%0d,%0d)", Owner, Reader));
    env.finish($sformatf(
               "chained behind an entry: done %0d cycles after the held CompAck arrived",
               chained.done_cycle - ack_arrival
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// CompAck with a stale, unknown or foreign DBID
// ----------------------------------------------------------------------------

class test_ack_bad_dbid extends mhn_test;
  localparam int AckDelay = 500;

  function new(mhn_env env);
    super.new(env);
  endfunction

  function rsp_flit_t comp_ack(int source, int dbid);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    flit.src_id = node_id_t'(source);
    flit.txn_id = 8'h3c;
    flit.opcode = RSP_COMP_ACK;
    flit.dbid   = dbid_t'(dbid);
    return flit;
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req done_read;
    mhn_core_req held_read;
    int          expected_count;
    no_backpressure();
    boot();
    expected_count = 0;

    // Stale: the entry of a finished read
    line = fresh_line(0);
    env.do_request(3, REQ_MAKE_UNIQUE, line, done_read);
    env.wait_quiet();
    if (!dbid_in_table(done_read.dbid))
      mhn_log::error("the MakeUnique did not use a CompAck entry");
    env.xbar.inject_rsp(0, comp_ack(3, done_read.dbid));
    expected_count++;
    env.wait_cycles(50);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'(expected_count), "UNEXP_COUNT after a stale CompAck");

    // Unknown: past the table, and between the two ranges
    env.xbar.inject_rsp(0, comp_ack(3, ACK_DBID_LAST + 1));
    env.wait_cycles(20);
    env.xbar.inject_rsp(0, comp_ack(3, NUM_TRK + 1));
    expected_count += 2;
    env.wait_cycles(50);
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'(expected_count), "UNEXP_COUNT after unknown DBIDs");

    // Foreign: the DBID of a held entry from another core leaves the entry alone
    env.xbar.add_rule(1'b0, 4, HOME_NODE_BASE, int'(RSP_COMP_ACK), AckDelay, 1);
    held_read = env.cores[4].queue_request(REQ_MAKE_UNIQUE, fresh_line(0));
    env.wait_done(held_read);
    env.xbar.inject_rsp(0, comp_ack(7, held_read.dbid));
    expected_count++;
    env.wait_quiet();
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'(expected_count), "UNEXP_COUNT after a foreign CompAck");

    // The slice still serves the line
    read_shared(30, line);
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    checkpoint();
    env.finish($sformatf("unexpected CompAcks counted %0d of %0d", expected_count, 4));
  endtask
endclass

// ----------------------------------------------------------------------------
// Reset with entries occupied, and a request in the first cycle after it
// ----------------------------------------------------------------------------

class test_ack_reset_occupied extends mhn_test;
  localparam int AckDelay = 3000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req held     [$];
    mhn_core_req early;
    mhn_core_req after    [$];
    int          in_table;
    no_backpressure();
    boot();

    env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE, int'(RSP_COMP_ACK), AckDelay, NUM_ACK + 4);
    for (int index = 0; index < NUM_ACK + 4; index++) begin
      held.push_back(env.cores[index].queue_request(REQ_MAKE_UNIQUE, fresh_line(0)));
    end
    foreach (held[index]) env.wait_done(held[index], AckDelay);

    env.reset();
    early = env.cores[40].queue_request(REQ_READ_SHARED, fresh_line(0));
    env.wait_scrub();
    env.wait_done(early);

    for (int index = 0; index < NUM_ACK; index++) begin
      after.push_back(env.cores[index].queue_request(REQ_MAKE_UNIQUE, fresh_line(0)));
    end
    in_table = 0;
    foreach (after[index]) begin
      env.wait_done(after[index]);
      if (dbid_in_table(after[index].dbid)) in_table++;
    end
    if (in_table != NUM_ACK) begin
      mhn_log::error($sformatf("%0d of %0d reads found an entry after reset", in_table, NUM_ACK));
    end
    checkpoint();
    env.finish($sformatf(
               "reset with %0d reads waiting for CompAck, %0d of %0d entries free after it",
               held.size(),
               in_table,
               NUM_ACK
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_ack_test_create(string name, mhn_env env);
  test_a1_lock_drop_wake  a1_test;
  test_ack_table_full     full_test;
  test_ack_chain          chain_test;
  test_ack_bad_dbid       bad_dbid_test;
  test_ack_reset_occupied reset_test;
  case (name)
    "a1_lock_drop_wake": begin
      a1_test = new(env);
      return a1_test;
    end
    "ack_table_full": begin
      full_test = new(env);
      return full_test;
    end
    "ack_chain": begin
      chain_test = new(env);
      return chain_test;
    end
    "ack_bad_dbid": begin
      bad_dbid_test = new(env);
      return bad_dbid_test;
    end
    "ack_reset_occupied": begin
      reset_test = new(env);
      return reset_test;
    end
    default: return null;
  endcase
endfunction
