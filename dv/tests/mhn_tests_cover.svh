// ============================================================================
// mhn_tests_cover.svh  Short tests of rare directory, error and atomic cases
// ============================================================================

// ----------------------------------------------------------------------------
// Promotion into a way left free while the victim entry was locked
// ----------------------------------------------------------------------------

class test_promote_free_way extends mhn_victim_test;
  localparam int AnswerDelay = 600;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task expect_set_victims(int set, int count, string what);
    line_addr_t held[$];
    victim_lines(0, set, held);
    if (held.size() != count) begin
      mhn_log::error($sformatf("%s: set %0d has %0d victim entries, expected %0d", what, set,
                               held.size(), count));
    end
  endtask

  task run();
    int                 set;
    int                 owner;
    line_addr_t         lines  [$];
    line_addr_t         demoted[$];
    line_addr_t         in_ways[$];
    line_addr_t         freed;
    mhn_core_req        locks  [$];
    mhn_core_req        held_hit;
    mhn_core_req        handle;
    bit          [31:0] hits;
    if (NUM_TRK <= NUM_WAYS) begin
      mhn_log::fatal($sformatf("%0d trackers: the test locks %0d ways and needs one more tracker",
                               NUM_TRK, NUM_WAYS));
    end
    no_backpressure();
    env.cfg.silent_drop_pct = 0;
    boot();

    // A full set and one line beyond it, which is demoted
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS + 1, 1'b0, lines);
    checkpoint();
    victim_lines(0, set, demoted);
    if (demoted.size() != 1) begin
      mhn_log::fatal($sformatf("%0d victim entries for one line beyond set %0d", demoted.size(),
                               set));
    end
    foreach (lines[index]) if (lines[index] != demoted[0]) in_ways.push_back(lines[index]);

    // Every way locked by a read that waits for memory, so the victim hit is
    // updated in place. Its tracker keeps the victim entry locked until the
    // owner's snoop response, which is held back, although the requester
    // gets the forwarded data at once.
    share_lines(in_ways, 20);
    env.mems[0].hold_reads = 1'b1;
    foreach (in_ways[index]) begin
      locks.push_back(hold_lock(in_ways[index], free_reader(in_ways[index], 40 + index)));
    end
    env.wait_cycles(300);
    owner = owner_of(demoted[0]);
    env.xbar.add_rule(1'b0, owner, HOME_NODE_BASE, -1, AnswerDelay, 1);
    held_hit = env.cores[free_reader(demoted[0], 60)].queue_request(REQ_READ_SHARED, demoted[0]);
    env.wait_cycles(100);
    env.mems[0].hold_reads = 1'b0;
    wait_all(locks);
    expect_set_victims(set, 1, "after the update in place");

    // Every holder of one way's line drops it, so the way is left INV while
    // the only victim entry of the set is locked and cannot refill it
    freed = in_ways[0];
    foreach (env.cores[core]) begin
      if (env.cores[core].state_of(freed) != CS_I) request(core, REQ_EVICT, freed, handle);
    end
    env.wait_done(held_hit);
    expect_grant(held_hit, ST_SC);
    expect_set_victims(set, 1, "after the way was freed");

    // The next hit finds a free way and promotes the entry into it
    request(free_reader(demoted[0], 8), REQ_READ_SHARED, demoted[0], handle);
    expect_grant(handle, ST_SC);
    expect_set_victims(set, 0, "after the promotion into the free way");
    checkpoint();
    read_reg(0, REG_CNT_VIC_HIT, hits);
    if (hits != 2) mhn_log::error($sformatf("CNT_VIC_HIT %0d after two victim hits", hits));
    env.finish($sformatf("set %0d: update in place with %0d ways locked, then promotion into a free way",
                         set, in_ways.size()));
  endtask
endclass

// ----------------------------------------------------------------------------
// A victim hit that waits first for a way and then for its own draining entry
// ----------------------------------------------------------------------------

// Set A holds one line beyond its ways, demoted into victim entry 0, and set
// B fills the other victim entries, so entry 0 is the least recently used. A
// read of the demoted line with the victim directory off cannot swap, so a
// way of A is back-invalidated in place for it. Before that way is cleared,
// the victim directory is turned on and a miss in B back-invalidates the
// least recently used entry, which holds the read's own line. The read then
// replays against a draining entry and waits again.
class test_victim_waits extends mhn_victim_test;
  localparam int WayDelay = 150;
  localparam int EntryDelay = 500;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task valid_entries(int slice, output int count);
    count = 0;
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_entry_t entry;
      dir_access.read_victim(slice, index, entry);
      if (entry.vstate == VIC_VALID) count++;
    end
  endtask

  task run();
    int                 sets    [$];
    line_addr_t         lines   [$];
    line_addr_t         demoted [$];
    vic_entry_t         entry;
    mhn_core_req        read;
    mhn_core_req        miss;
    int unsigned        starts;
    int                 valid;
    bit          [31:0] overflow;
    bit          [31:0] other;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 4;
    env.cfg.cache_lines      = 8;
    env.cfg.silent_drop_pct  = 0;
    boot();
    distinct_sets(2, sets);

    // Victim entry 0 for set A, every other entry for set B
    own_lines(0, sets[0], 0, NUM_WAYS + 1, 1'b0, lines);
    checkpoint();
    victim_lines(0, sets[0], demoted);
    if (demoted.size() != 1) begin
      mhn_log::fatal($sformatf("%0d victim entries for one line beyond set %0d", demoted.size(),
                               sets[0]));
    end
    lines.delete();
    own_lines(0, sets[1], 20, NUM_WAYS + NUM_VIC - 1, 1'b0, lines);
    checkpoint();
    valid_entries(0, valid);
    if (valid != NUM_VIC) begin
      mhn_log::fatal($sformatf("%0d valid victim entries, expected %0d", valid, NUM_VIC));
    end

    // The read of the demoted line waits for a way of its set
    starts = env.model.binv_starts[0];
    set_victim_enable(0, 1'b0);
    env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE, int'(RSP_SNP_RESP), WayDelay, 1);
    read = env.cores[free_reader(demoted[0], 50)].queue_request(REQ_READ_SHARED, demoted[0]);
    wait_binv_starts(0, starts + 1);

    // The overflow of a miss in set B drains the demoted line's entry
    set_victim_enable(0, 1'b1);
    env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE, int'(RSP_SNP_RESP), EntryDelay, 1);
    miss = env.cores[free_reader(lines[0], 60)].queue_request(REQ_READ_UNIQUE,
                                                              fresh_line(0, sets[1]));
    wait_binv_starts(0, starts + 2);
    env.wait_cycles(2);
    dir_access.read_victim(0, 0, entry);
    mhn_log::info($sformatf("victim entry 0 state %0d line %s after the overflow", entry.vstate,
                            mhn_addr::str(mhn_scoreboard::victim_line(entry.line, 0))));

    // Both end once their back-invalidations are done, the read with no other
    // holder of its line
    env.wait_done(read);
    env.wait_done(miss);
    expect_grant(read, ST_UC);
    expect_grant(miss, ST_UC);
    checkpoint();
    check_binv_counters(0, overflow, other);
    if (overflow != 1 || other != 1) begin
      mhn_log::error($sformatf("CNT_BINV_OVF %0d and CNT_BINV_OTHER %0d, expected 1 and 1",
                               overflow, other));
    end
    env.finish($sformatf("victim hit in set %0d waits for a way, then for its draining entry",
                         sets[0]));
  endtask
endclass

// ----------------------------------------------------------------------------
// Purge of a set against promotions in the same set
// ----------------------------------------------------------------------------

// The purge walks the sets from 0 up, so set 0 is purged a few cycles after
// the purge starts and the last set just before it ends. A victim hit of set
// 0 is sent at offsets around the start and one of the last set at offsets
// around the end, which an idle purge measured first.
class test_purge_meets_promotion extends mhn_victim_test;
  localparam int Target = 9;
  localparam int PurgeAt = 4;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task purge(output int unsigned cycles);
    bit [31:0] status;
    int unsigned start;
    start = mhn_log::cycle;
    write_reg(0, REG_CTRL, 32'h3);
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 40000) mhn_log::fatal("purge busy after 40000 cycles");
    end while (status[1]);
    if (!status[2]) mhn_log::error("PURGE_DONE clear after the purge");
    env.model.apply_purge(0, Target);
    cycles = mhn_log::cycle - start;
  endtask

  task sweep(int set, int first, int count);
    line_addr_t  held[$];
    mhn_core_req hit;
    int unsigned cycles;
    for (int offset = first; offset < first + count; offset++) begin
      victim_lines(0, set, held);
      if (held.size() != 1) begin
        mhn_log::fatal($sformatf("offset %0d: %0d victim entries in set %0d, expected 1", offset,
                                 held.size(), set));
      end
      fork
        begin
          env.wait_cycles(offset);
          hit = env.cores[free_reader(held[0], 30 + offset % 32)].queue_request(REQ_READ_SHARED,
                                                                                held[0]);
        end
        begin
          env.wait_cycles(PurgeAt);
          purge(cycles);
        end
      join
      env.wait_done(hit);
      if (hit.err != ERR_OK) mhn_log::error($sformatf("set %0d offset %0d: victim hit failed", set,
                                                      offset));
      checkpoint();
    end
  endtask

  task run();
    line_addr_t  lines[$];
    int unsigned walk;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    env.cfg.cache_lines      = 8;
    env.cfg.silent_drop_pct  = 0;
    boot();
    own_lines(0, 0, 10, NUM_WAYS + 1, 1'b0, lines);
    own_lines(0, NUM_SETS - 1, 40, NUM_WAYS + 1, 1'b0, lines);
    checkpoint();
    env.cores[Target].go_offline();
    env.rule_check.offline[Target] = 1'b1;
    env.model.set_offline(0, Target, 1'b1);
    write_reg(0, REG_OFFLINE_LO, 32'(1 << Target));
    write_reg(0, REG_PURGE_TARGET, Target);
    purge(walk);
    sweep(0, 0, 12);
    sweep(NUM_SETS - 1, walk - 16, 20);
    env.finish($sformatf("32 purges against victim hits of sets 0 and %0d, idle purge %0d cycles",
                         NUM_SETS - 1, walk));
  endtask
endclass

// ----------------------------------------------------------------------------
// Uncorrectable ways in two rows read back to back
// ----------------------------------------------------------------------------

// The second row's reports wait in the queue behind those of the first, and
// every way of both rows must still be logged, retired in order and freed.
class test_ecc_report_queue extends mhn_test;
  localparam int FirstWays = 6;
  localparam int SecondWays = 2;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task spoil(int set, int ways);
    logic     [ROW_W-1:0] row;
    dir_row_t             raw;
    dir_access.read_row(0, set, raw);
    row = ROW_W'(raw);
    for (int way = 0; way < ways; way++) begin
      row[way*ENTRY_W+2]  = ~row[way*ENTRY_W+2];
      row[way*ENTRY_W+11] = ~row[way*ENTRY_W+11];
    end
    dir_access.write_row(0, set, dir_row_t'(row));
  endtask

  task run();
    int          sets    [2];
    int          ways    [2];
    int          entry;
    mhn_core_req handles [2];
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    boot();
    write_reg(0, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));
    sets[0] = $urandom_range(NUM_SETS - 2, 0);
    sets[1] = sets[0] + 1;
    ways[0] = FirstWays;
    ways[1] = SecondWays;
    foreach (sets[index]) spoil(sets[index], ways[index]);

    // Two misses, one in each spoiled set, reach the slice in consecutive cycles
    foreach (handles[index]) begin
      handles[index] = env.cores[10+index].queue_request(REQ_READ_UNIQUE,
                                                         fresh_line(0, sets[index]));
    end
    foreach (handles[index]) begin
      env.wait_done(handles[index]);
      expect_grant(handles[index], ST_UC);
    end
    env.wait_quiet();

    // The first report is logged, and the retire table holds every way in
    // report order
    expect_reg(0, REG_ECC_LOG, 32'h87ff_000f, {1'b1, 4'h0, 11'(sets[0]), 12'h0, 4'd0},
               "ECC_LOG after two spoiled rows");
    expect_reg(0, REG_IRQ_STATUS, 32'h18, 32'(1 << IRQ_ECC_UNCORR),
               "ECC_UNCORR without RETIRE_OVF after two spoiled rows");
    entry = 0;
    foreach (sets[index]) begin
      for (int way = 0; way < ways[index]; way++) begin
        expect_reg(0, REG_RETIRE0 + 12'(4 * entry), 32'h87ff_000f,
                   {1'b1, 4'h0, 11'(sets[index]), 12'h0, 4'(way)},
                   $sformatf("retire entry %0d", entry));
        entry++;
      end
    end
    expect_reg(0, REG_RETIRE0 + 12'(4 * entry), 32'h8000_0000, 0, "retire entry after the last");

    // Freed, the ways are in service again
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    write_reg(0, REG_RETIRE_FREE, 32'((1 << entry) - 1));
    for (int index = 0; index < entry; index++) begin
      expect_reg(0, REG_RETIRE0 + 12'(4 * index), 32'h8000_0000, 0, "retire entry after the free");
    end
    foreach (sets[index]) read_unique(20 + index, fresh_line(0, sets[index]));
    checkpoint();
    env.finish($sformatf("%0d and %0d uncorrectable ways in sets %0d and %0d, read back to back",
                         FirstWays, SecondWays, sets[0], sets[1]));
  endtask
endclass

// ----------------------------------------------------------------------------
// Swap and CompareSwap from cores
// ----------------------------------------------------------------------------

class test_core_swaps extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task core_atomic(int core, amo_desc_t amo, line_addr_t line);
    mhn_core_req handle;
    handle = env.cores[core].queue_atomic(amo, line);
    env.wait_done(handle);
    atomics++;
    if (handle.err != ERR_OK) begin
      mhn_log::error($sformatf("core %0d %s on %s ended with %s", core, mhn_amo_ref::str(amo),
                               mhn_addr::str(line), handle.err.name()));
    end
  endtask

  // Each line is first owned dirty by another core, so the atomic takes its
  // old value from the owner's data
  task run();
    line_addr_t line;
    boot();
    for (int size = 0; size <= 4; size++) begin
      int         bytes;
      int         offset;
      amo_value_t old;
      bytes  = mhn_amo_ref::bytes_of(size);
      offset = (size * 24) % 64 & ~(bytes - 1);
      if (size <= 3) begin
        line = fresh_line(size % 2);
        make_owned(30 + size, line, 1'b1);
        core_atomic(3, describe(REQ_ATOMIC_SWAP, AMO_ADD, size, offset, edge_value(5, bytes)),
                    line);
        expect_state(line, "INV");
      end
      if (size >= 1) begin
        line = fresh_line(size % 2);
        make_owned(40 + size, line, 1'b1);
        old = amo_value_t'(env.sb.latest(line) >> (8 * offset));
        core_atomic(4, describe(REQ_ATOMIC_COMPARE, AMO_ADD, size, offset,
                                old & mhn_amo_ref::mask_of(bytes), edge_value(5, bytes)), line);
        core_atomic(5, describe(REQ_ATOMIC_COMPARE, AMO_ADD, size, offset, edge_value(5, bytes),
                                edge_value(4, bytes)), line);
      end
    end
    checkpoint();
    env.finish($sformatf("%0d Swap and CompareSwap atomics from cores", atomics));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_cover_test_create(string name, mhn_env env);
  test_promote_free_way      promote_free_way_test;
  test_victim_waits          victim_waits_test;
  test_purge_meets_promotion purge_meets_promotion_test;
  test_ecc_report_queue      ecc_report_queue_test;
  test_core_swaps            core_swaps_test;
  case (name)
    "promote_free_way": begin
      promote_free_way_test = new(env);
      return promote_free_way_test;
    end
    "victim_waits": begin
      victim_waits_test = new(env);
      return victim_waits_test;
    end
    "purge_meets_promotion": begin
      purge_meets_promotion_test = new(env);
      return purge_meets_promotion_test;
    end
    "ecc_report_queue": begin
      ecc_report_queue_test = new(env);
      return ecc_report_queue_test;
    end
    "core_swaps": begin
      core_swaps_test = new(env);
      return core_swaps_test;
    end
    default: return null;
  endcase
endfunction
