// ============================================================================
// mhn_tests_victim.svh  Victim directory and back-invalidation tests
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

class mhn_victim_test extends mhn_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // New lines of one set, each read unique by its own core, issued together
  task own_lines(int slice, int set, int first_core, int count, bit dirty,
                 ref line_addr_t lines[$]);
    mhn_core_req handles[$];
    for (int index = 0; index < count; index++) begin
      line_addr_t line;
      line = fresh_line(slice, set);
      lines.push_back(line);
      handles.push_back(env.cores[(first_core+index)%NUM_CORES].queue_request(REQ_READ_UNIQUE, line
                        ));
    end
    foreach (handles[index]) begin
      env.wait_done(handles[index]);
      if (handles[index].err != ERR_OK) begin
        mhn_log::error($sformatf("ReadUnique of %s failed", mhn_addr::str(handles[index].line)));
      end
      if (dirty && env.cores[(first_core+index)%NUM_CORES].state_of(
              handles[index].line
          ) == CS_E) begin
        env.cores[(first_core+index)%NUM_CORES].store(handles[index].line);
      end
    end
  endtask

  function int owner_of(line_addr_t line);
    return env.model.state_of(line).owner();
  endfunction

  // A second holder turns an owned line into a shared one, so that later
  // reads of it need no snoop
  task share_lines(line_addr_t lines[$], int first_reader);
    mhn_core_req handles[$];
    foreach (lines[index]) begin
      if (env.model.state_of(lines[index]).fmt != FMT_EX) continue;
      handles.push_back(env.cores[free_reader(lines[index], first_reader+index)].queue_request(
                        REQ_READ_SHARED, lines[index]));
    end
    foreach (handles[index]) env.wait_done(handles[index]);
  endtask

  // A read of a shared line waits for its memory data while the memory holds
  // reads, and keeps the lock of the line's location meanwhile. It holds no
  // snoop job, because the snoop engine's jobs gate every lookup.
  function mhn_core_req hold_lock(line_addr_t line, int reader);
    if (!env.model.state_of(line).is_shared()) begin
      mhn_log::error($sformatf("lock of %s, which is not shared", mhn_addr::str(line)));
    end
    return env.cores[reader].queue_request(REQ_READ_SHARED, line);
  endfunction

  // Delays the answer of an owner to the next snoop it gets from a home
  function void hold_snoop_answer(int owner, int slice, bit dirty, int delay);
    if (dirty) begin
      env.xbar.add_rule(1'b1, owner, HOME_NODE_BASE + slice, int'(DAT_SNP_RESP_DATA), delay, 2);
    end else begin
      env.xbar.add_rule(1'b0, owner, HOME_NODE_BASE + slice, int'(RSP_SNP_RESP), delay, 1);
    end
  endfunction

  // Lines held in valid victim entries of a slice, read through the backdoor
  // to choose stimulus only
  task victim_lines(int slice, int set, ref line_addr_t lines[$]);
    lines.delete();
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_entry_t entry;
      line_addr_t line;
      dir_access.read_victim(slice, index, entry);
      if (entry.vstate != VIC_VALID) continue;
      line = mhn_scoreboard::victim_line(entry.line, slice);
      if (set >= 0 && mhn_addr::set_of(line) != set) continue;
      lines.push_back(line);
    end
  endtask

  // A core that does not hold the line and has nothing open for it
  function int free_reader(line_addr_t line, int first);
    for (int step = 0; step < NUM_CORES; step++) begin
      int core;
      core = (first + step) % NUM_CORES;
      if (env.cores[core].state_of(line) == CS_I && !env.cores[core].by_line.exists(line)) begin
        return core;
      end
    end
    return -1;
  endfunction

  task wait_all(mhn_core_req handles[$], int limit = 20000);
    foreach (handles[index]) env.wait_done(handles[index], limit);
  endtask

  function int count_done(mhn_core_req handles[$]);
    int count;
    count = 0;
    foreach (handles[index]) if (handles[index].done) count++;
    return count;
  endfunction

  function int binv_wb_crossings();
    int count;
    count = 0;
    foreach (env.cores[core]) count += env.cores[core].binv_wb_crossings;
    return count;
  endfunction

  function void distinct_sets(int count, ref int sets[$]);
    int base;
    sets.delete();
    base = $urandom_range(NUM_SETS - 1, 0);
    for (int index = 0; index < count; index++) sets.push_back((base + 37 * index) % NUM_SETS);
  endfunction

endclass

// ----------------------------------------------------------------------------
// R2: two demotions race for the last free victim entry
// ----------------------------------------------------------------------------

class test_vic_last_entry_race extends mhn_victim_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 sets        [$];
    line_addr_t         lines       [$];
    line_addr_t         in_victim   [$];
    mhn_core_req        race        [$];
    mhn_core_req        burst       [$];
    bit          [31:0] overflow;
    bit          [31:0] other;
    int                 binv_before;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    boot();
    distinct_sets(6, sets);

    // Four full sets and 63 demoted lines leave one victim entry free
    for (int index = 0; index < 4; index++) own_lines(0, sets[index], index * 16, 16, 1'b0, lines);
    for (int index = 0; index < 4; index++) begin
      own_lines(0, sets[index], index * 16 + 1, index == 3 ? NUM_VIC - 49 : 16, 1'b0, lines);
    end
    own_lines(0, sets[4], 3, 16, 1'b0, lines);
    own_lines(0, sets[5], 7, 16, 1'b0, lines);
    checkpoint();
    if (env.model.binv_starts[0] != 0) begin
      mhn_log::error(
          $sformatf(
          "%0d back-invalidations while victim entries were free", env.model.binv_starts[0]));
    end
    victim_lines(0, -1, in_victim);
    if (in_victim.size() != NUM_VIC - 1) begin
      mhn_log::error(
          $sformatf(
          "%0d lines beyond their sets, %0d valid victim entries", NUM_VIC - 1, in_victim.size()));
    end

    // Misses in two full sets reach the slice in consecutive cycles
    race.push_back(env.cores[60].queue_request(REQ_READ_UNIQUE, fresh_line(0, sets[4])));
    race.push_back(env.cores[61].queue_request(REQ_READ_UNIQUE, fresh_line(0, sets[5])));
    wait_all(race);
    checkpoint();
    if (env.model.binv_starts[0] != 1) begin
      mhn_log::error($sformatf(
                     "%0d back-invalidations for two demotions into one free entry, expected 1",
                     env.model.binv_starts[0]
                     ));
    end

    // Victim hits race the choice of the entries to back-invalidate
    binv_before = env.model.binv_starts[0];
    victim_lines(0, -1, in_victim);
    for (int index = 0; index < 6; index++) begin
      burst.push_back(env.cores[40+index].queue_request(
                      REQ_READ_UNIQUE, fresh_line(0, sets[index%4])));
    end
    foreach (in_victim[index]) begin
      int reader;
      if (index >= 24) break;
      reader = free_reader(in_victim[index], 46 + index);
      if (reader >= 0)
        burst.push_back(env.cores[reader].queue_request(REQ_READ_SHARED, in_victim[index]));
    end
    wait_all(burst);
    checkpoint();
    check_binv_counters(0, overflow, other);
    if (other != 0)
      mhn_log::error($sformatf("CNT_BINV_OTHER %0d with the victim directory on", other));
    if (env.model.binv_starts[0] == binv_before) begin
      mhn_log::error("no back-invalidation in the burst with a full victim directory");
    end
    env.finish($sformatf(
               "last victim entry race: %0d back-invalidations, CNT_BINV_OVF %0d, burst of %0d with %0d victim hits",
               env.model.binv_starts[0],
               overflow,
               burst.size(),
               burst.size() - 6
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Protocol model 6.7: demotions in consecutive cycles claim distinct entries
// ----------------------------------------------------------------------------

class test_victim_claims extends mhn_victim_test;
  localparam int Sets = 12;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 sets     [$];
    line_addr_t         lines    [$];
    line_addr_t         held     [$];
    mhn_core_req        burst    [$];
    bit          [31:0] overflow;
    bit          [31:0] other;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    boot();
    distinct_sets(Sets, sets);
    foreach (sets[index]) own_lines(0, sets[index], index * 5, 16, index % 2, lines);
    checkpoint();

    // One miss per full set, back to back, twice
    for (int round = 0; round < 2; round++) begin
      burst.delete();
      foreach (sets[index]) begin
        burst.push_back(env.cores[(index+round*Sets)%NUM_CORES].queue_request(
                        REQ_READ_UNIQUE, fresh_line(0, sets[index])));
      end
      wait_all(burst);
      checkpoint();
    end
    victim_lines(0, -1, held);
    if (held.size() != 2 * Sets) begin
      mhn_log::error($sformatf("%0d demotions, %0d valid victim entries", 2 * Sets, held.size()));
    end
    check_binv_counters(0, overflow, other);
    if (overflow != 0 || other != 0) begin
      mhn_log::error(
          $sformatf(
          "back-invalidations with free victim entries: %0d overflow, %0d other", overflow, other));
    end
    env.finish($sformatf(
               "%0d demotions in two bursts, %0d victim entries held", 2 * Sets, held.size()));
  endtask
endclass

// ----------------------------------------------------------------------------
// R3: victim directory disabled, a hot set back-invalidated in place
// ----------------------------------------------------------------------------

class test_ovf_disabled extends mhn_victim_test;
  localparam int Misses = 24;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 set;
    line_addr_t         lines          [$];
    mhn_core_req        burst          [$];
    bit          [31:0] overflow;
    bit          [31:0] other;
    int unsigned        victims_before;
    boot();
    set_victim_enable(0, 1'b0);
    expect_reg(0, REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL after clearing VIC_EN");
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS / 2, 1'b1, lines);
    own_lines(0, set, NUM_WAYS / 2, NUM_WAYS / 2, 1'b0, lines);

    // Every miss needs one way of the full set, and reads of the resident
    // lines may hit ways under back-invalidation
    for (int index = 0; index < Misses; index++) begin
      burst.push_back(env.cores[16+index].queue_request(REQ_READ_UNIQUE, fresh_line(0, set)));
    end
    for (int index = 0; index < 4; index++) begin
      burst.push_back(env.cores[40+index].queue_request(REQ_READ_SHARED, lines[index*4]));
    end
    wait_all(burst);
    victims_before = env.sb.victim_lines_seen;
    checkpoint();
    if (env.sb.victim_lines_seen != victims_before) begin
      mhn_log::error(
          $sformatf(
          "%0d victim entries valid with VIC_EN clear", env.sb.victim_lines_seen - victims_before));
    end
    check_binv_counters(0, overflow, other);
    if (overflow != 0) mhn_log::error($sformatf("CNT_BINV_OVF %0d with VIC_EN clear", overflow));
    if (other < Misses) begin
      mhn_log::error($sformatf("CNT_BINV_OTHER %0d for %0d misses into a full set", other, Misses));
    end
    env.finish($sformatf(
               "victim directory off: %0d misses into a full set, CNT_BINV_OTHER %0d, max request age %0d",
               Misses,
               other,
               env.max_request_age
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// R3 and A1: every way of a set pinned or locked, victim directory off
// ----------------------------------------------------------------------------

class test_hot_set_pinned extends mhn_victim_test;
  localparam int Hold = 3000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 set;
    int                 other_set;
    line_addr_t         lines       [$];
    line_addr_t         lines_locked[$];
    mhn_core_req        locks       [$];
    mhn_core_req        misses      [$];
    mhn_core_req        waiting     [$];
    mhn_core_req        readers     [$];
    mhn_core_req        late;
    bit          [31:0] overflow;
    bit          [31:0] other;
    boot();
    set_victim_enable(0, 1'b0);
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS, 1'b0, lines);

    // Half the ways locked by reads whose memory data is held back
    for (int index = 0; index < NUM_WAYS / 2; index++) lines_locked.push_back(lines[index]);
    share_lines(lines_locked, 16);
    env.mems[0].hold_reads = 1'b1;
    foreach (lines_locked[index]) locks.push_back(hold_lock(lines_locked[index], 24 + index));
    env.wait_cycles(300);

    // The other half pinned by back-invalidations whose answers are late
    for (int index = NUM_WAYS / 2; index < NUM_WAYS; index++)
      hold_snoop_answer(index, 0, 1'b0, Hold);
    for (int index = 0; index < NUM_WAYS / 2; index++) begin
      misses.push_back(env.cores[32+index].queue_request(REQ_READ_UNIQUE, fresh_line(0, set)));
    end
    wait_binv_starts(0, NUM_WAYS / 2);
    if (env.model.binv_in_flight(0) != NUM_BINV) begin
      mhn_log::error(
          $sformatf(
          "%0d back-invalidations in flight, expected every slot", env.model.binv_in_flight(0)));
    end

    // A further miss has no way, and a read of a pinned line waits
    waiting.push_back(env.cores[40].queue_request(REQ_READ_UNIQUE, fresh_line(0, set)));
    waiting.push_back(env.cores[41].queue_request(REQ_READ_SHARED, env.model.last_binv_line[0]));
    env.wait_cycles(800);
    if (count_done(waiting) != 0 || count_done(misses) != 0 || count_done(locks) != 0) begin
      mhn_log::error($sformatf(
                     "%0d requests done while every way of the set was locked or pinned",
                     count_done(
                         waiting
                     ) + count_done(
                         misses
                     ) + count_done(
                         locks
                     )
                     ));
    end
    env.mems[0].hold_reads = 1'b0;
    wait_all(locks);
    wait_all(misses);
    wait_all(waiting);
    checkpoint();

    // A1: every way locked by a CompAck entry or tracker whose CompAck is late
    other_set = (set + 1) % NUM_SETS;
    for (int index = 0; index < NUM_WAYS; index++) begin
      env.xbar.add_rule(1'b0, 44 + index, HOME_NODE_BASE, int'(RSP_COMP_ACK), 1500, 1);
    end
    for (int index = 0; index < NUM_WAYS; index++) begin
      readers.push_back(env.cores[44+index].queue_request(REQ_READ_SHARED, fresh_line(0, other_set)
                        ));
    end
    wait_all(readers);
    late = env.cores[0].queue_request(REQ_READ_UNIQUE, fresh_line(0, other_set));
    env.wait_cycles(300);
    if (late.done) mhn_log::error("a miss completed while every way of its set was locked");
    env.wait_done(late, 10000);
    checkpoint();
    check_binv_counters(0, overflow, other);
    if (overflow != 0) mhn_log::error($sformatf("CNT_BINV_OVF %0d with VIC_EN clear", overflow));
    env.finish($sformatf(
               "set pinned and locked: CNT_BINV_OTHER %0d, late CompAck miss done after %0d cycles",
               other,
               late.done_cycle - late.issue_cycle
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// C4: requests behind a back-invalidation join the first one's chain
// ----------------------------------------------------------------------------

class test_binv_vs_request extends mhn_victim_test;
  localparam int Hold = 1500;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 set;
    line_addr_t         lines    [$];
    line_addr_t         target;
    mhn_core_req        miss;
    mhn_core_req        first;
    mhn_core_req        second;
    mhn_core_req        third;
    bit          [31:0] overflow;
    bit          [31:0] other;
    boot();
    set_victim_enable(0, 1'b0);
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS, 1'b0, lines);
    for (int index = 0; index < NUM_WAYS; index++) hold_snoop_answer(index, 0, 1'b0, Hold);

    miss = env.cores[20].queue_request(REQ_READ_UNIQUE, fresh_line(0, set));
    wait_binv_starts(0, 1);
    target = env.model.last_binv_line[0];

    // No tracker holds the line, so the first waits behind the slot and the
    // later ones behind the first
    first  = env.cores[21].queue_request(REQ_READ_UNIQUE, target);
    env.wait_cycles(20);
    second = env.cores[22].queue_request(REQ_READ_SHARED, target);
    env.wait_cycles(20);
    third = env.cores[23].queue_request(REQ_READ_UNIQUE, target);
    env.wait_done(miss);
    env.wait_done(first);
    env.wait_done(second);
    env.wait_done(third);
    env.xbar.rules.delete();
    if (!(first.done_cycle < second.done_cycle && second.done_cycle < third.done_cycle)) begin
      mhn_log::error($sformatf(
                     "requests behind the back-invalidation done at %0d, %0d and %0d",
                     first.done_cycle,
                     second.done_cycle,
                     third.done_cycle
                     ));
    end
    if (first.done_cycle < miss.issue_cycle + Hold) begin
      mhn_log::error("the first request completed before the back-invalidation it waited for");
    end
    expect_grant(second, ST_SC, 21);
    expect_state(target, "EX(23)");
    checkpoint();
    check_binv_counters(0, overflow, other);
    env.finish($sformatf(
               "three requests behind slot of %s: done %0d, %0d, %0d cycles after the miss",
               mhn_addr::str(
                   target
               ),
               first.done_cycle - miss.issue_cycle,
               second.done_cycle - miss.issue_cycle,
               third.done_cycle - miss.issue_cycle
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Protocol model 6.4: a request allocated before the back-invalidation of
// its line started, and a later one that must not become a second head
// ----------------------------------------------------------------------------

class test_chain_behind_binv extends mhn_victim_test;
  localparam int Hold = 400;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 set;
    line_addr_t         lines        [$];
    mhn_core_req        firsts       [$];
    mhn_core_req        seconds      [$];
    mhn_core_req        miss;
    bit          [31:0] overflow;
    bit          [31:0] other;
    int                 target_index;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    boot();
    set_victim_enable(0, 1'b0);
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS, 1'b0, lines);
    for (int index = 0; index < NUM_WAYS; index++) hold_snoop_answer(index, 0, 1'b0, Hold);

    // The miss reaches the slice first and every resident line is read right
    // behind it, so the read of the chosen line is allocated in time
    miss = env.cores[40].queue_request(REQ_READ_UNIQUE, fresh_line(0, set));
    env.wait_cycles(1);
    foreach (lines[index])
      firsts.push_back(env.cores[16+index].queue_request(REQ_READ_SHARED, lines[index]));
    env.wait_cycles(8);
    foreach (lines[index])
      seconds.push_back(env.cores[44+index].queue_request(REQ_READ_SHARED, lines[index]));
    env.wait_done(miss);
    wait_all(firsts);
    wait_all(seconds);
    env.xbar.rules.delete();

    target_index = -1;
    foreach (lines[index]) begin
      if (env.model.binv_history[0].size() != 0 && lines[index] == env.model.binv_history[0][0]) begin
        target_index = index;
      end
      if (seconds[index].done_cycle <= firsts[index].done_cycle) begin
        mhn_log::error($sformatf(
                       "line %0d: second read done at %0d, first at %0d",
                       index,
                       seconds[index].done_cycle,
                       firsts[index].done_cycle
                       ));
      end
    end
    if (env.model.binv_starts[0] == 0 || target_index < 0) begin
      mhn_log::error("no resident line of the set was back-invalidated");
    end else begin
      mhn_model_req first_read;
      first_read = env.model.by_key[mhn_model::key_of(16+target_index, firsts[target_index].txn)];
      if (first_read.arrival >= env.model.binv_start_cycle[0][0]) begin
        mhn_log::error($sformatf(
                       "the first read of line %0d was taken at %0d, after the back-invalidation snoop left at %0d",
                       target_index,
                       first_read.arrival,
                       env.model.binv_start_cycle[0][0]
                       ));
      end
    end
    checkpoint();
    check_binv_counters(0, overflow, other);
    env.finish($sformatf(
               "reads behind the back-invalidation of line %0d: %0d back-invalidations",
               target_index,
               env.model.binv_starts[0]
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Promotion into a set whose PLRU way is locked
// ----------------------------------------------------------------------------

class test_promote_locked extends mhn_victim_test;
  localparam int Limit = 2000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Locks every listed line, then reads the victim line, which must not wait
  // for the locks
  task hit_with_locks(line_addr_t locked[$], line_addr_t victim, int first_reader);
    mhn_core_req locks[$];
    mhn_core_req hit;
    share_lines(locked, first_reader);
    env.mems[0].hold_reads = 1'b1;
    foreach (locked[index]) begin
      locks.push_back(hold_lock(locked[index], free_reader(locked[index], first_reader + 16)));
    end
    env.wait_cycles(300);
    hit = env.cores[free_reader(victim, first_reader+32)].queue_request(REQ_READ_SHARED, victim);
    env.wait_done(hit, Limit);
    if (count_done(locks) != 0) mhn_log::error("a lock ended before the memory data was released");
    env.mems[0].hold_reads = 1'b0;
    wait_all(locks);
    checkpoint();
  endtask

  task expect_victims(int set, line_addr_t expected, string what);
    line_addr_t held[$];
    victim_lines(0, set, held);
    if (held.size() != 1 || held[0] != expected) begin
      mhn_log::error($sformatf(
                     "%s: set %0d has %0d victim entries, expected only %s",
                     what,
                     set,
                     held.size(),
                     mhn_addr::str(
                         expected
                     )
                     ));
    end
  endtask

  task run();
    int                set;
    line_addr_t        lines  [$];
    line_addr_t        demoted[$];
    line_addr_t        locked [$];
    line_addr_t        spare;
    bit         [31:0] hits;
    boot();
    set = $urandom_range(NUM_SETS - 1, 0);
    own_lines(0, set, 0, NUM_WAYS + 1, 1'b0, lines);
    checkpoint();
    victim_lines(0, set, demoted);
    if (demoted.size() != 1) begin
      mhn_log::fatal($sformatf("%0d victim entries for one line beyond set %0d", demoted.size(), set
                     ));
    end

    // Every way but one locked, so the one eligible way takes the promotion
    // and its line drops into the victim entry
    foreach (lines[index]) if (lines[index] != demoted[0]) locked.push_back(lines[index]);
    spare = locked.pop_front();
    hit_with_locks(locked, demoted[0], 16);
    expect_victims(set, spare, "after the promotion");

    // Every way locked, so the victim hit is updated in place
    locked.delete();
    foreach (env.model.lines[line]) begin
      if (mhn_addr::slice_of_line(
              line
          ) == 0 && mhn_addr::set_of(
              line
          ) == set && line != spare && env.model.lines[line].state.fmt != FMT_INV) begin
        locked.push_back(line);
      end
    end
    hit_with_locks(locked, spare, 0);
    expect_victims(set, spare, "after a hit with every way locked");
    read_reg(0, REG_CNT_VIC_HIT, hits);
    if (hits != 2) mhn_log::error($sformatf("CNT_VIC_HIT %0d after two victim hits", hits));
    env.finish($sformatf(
               "promotion with %0d ways locked, then update in place with %0d locked",
               NUM_WAYS - 1,
               locked.size()
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A writeback crosses the back-invalidation snoop of its line
// ----------------------------------------------------------------------------

class test_wb_binv_race extends mhn_victim_test;
  localparam int Rounds = 3;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t lines[$];
    mhn_core_req burst[$];
    bit [31:0] overflow;
    bit [31:0] other;
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    env.cfg.input_gap_pct    = 0;
    boot();
    set_victim_enable(0, 1'b0);
    for (int round = 0; round < Rounds; round++) begin
      int set;
      set = $urandom_range(NUM_SETS - 1, 0);
      lines.delete();
      burst.delete();
      own_lines(0, set, 0, NUM_WAYS, 1'b1, lines);

      // The miss reaches the slice first, then every owner writes back
      burst.push_back(env.cores[40].queue_request(REQ_READ_UNIQUE, fresh_line(0, set)));
      env.wait_cycles(2);
      foreach (lines[index]) begin
        burst.push_back(env.cores[index].queue_request(REQ_WRITE_BACK_FULL, lines[index]));
      end
      wait_all(burst);
      checkpoint();
    end
    if (binv_wb_crossings() == 0) mhn_log::error("no writeback crossed a back-invalidation snoop");
    check_binv_counters(0, overflow, other);
    env.finish($sformatf(
               "%0d rounds, %0d writebacks answered a back-invalidation snoop, CNT_BINV_OTHER %0d",
               Rounds,
               binv_wb_crossings(),
               other
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Full victim directory with every slot draining (layout build: 16 entries)
// ----------------------------------------------------------------------------

class test_vic_full_draining extends mhn_victim_test;
  localparam int Hold = 2500;
  localparam int Misses = 10;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int                 sets     [$];
    line_addr_t         lines    [$];
    line_addr_t         demoted  [$];
    mhn_core_req        misses   [$];
    mhn_core_req        hit;
    bit          [31:0] overflow;
    bit          [31:0] other;
    boot();
    distinct_sets(2, sets);
    own_lines(0, sets[0], 0, NUM_WAYS + NUM_VIC, 1'b0, lines);
    own_lines(0, sets[1], NUM_WAYS + NUM_VIC, NUM_WAYS, 1'b0, lines);
    checkpoint();
    victim_lines(0, -1, demoted);
    if (demoted.size() != NUM_VIC) begin
      mhn_log::error($sformatf("%0d of %0d victim entries valid", demoted.size(), NUM_VIC));
    end
    foreach (demoted[index]) hold_snoop_answer(owner_of(demoted[index]), 0, 1'b0, Hold);

    // Every slot drains an entry; the other demotions find none to start
    for (int index = 0; index < Misses; index++) begin
      misses.push_back(env.cores[48+index].queue_request(REQ_READ_UNIQUE, fresh_line(0, sets[1])));
    end
    wait_binv_starts(0, NUM_BINV);
    env.wait_cycles(200);
    if (env.model.binv_starts[0] != NUM_BINV || env.model.binv_in_flight(0) != NUM_BINV) begin
      mhn_log::error($sformatf(
                     "%0d back-invalidations started and %0d in flight, expected %0d",
                     env.model.binv_starts[0],
                     env.model.binv_in_flight(
                         0
                     ),
                     NUM_BINV
                     ));
    end
    hit = env.cores[60].queue_request(REQ_READ_SHARED, env.model.last_binv_line[0]);
    env.wait_cycles(600);
    if (count_done(misses) != 0 || hit.done) begin
      mhn_log::error($sformatf(
                     "%0d requests done while every victim entry was valid or draining",
                     count_done(
                         misses
                     ) + hit.done
                     ));
    end
    wait_all(misses);
    env.wait_done(hit);
    env.xbar.rules.delete();
    checkpoint();
    check_binv_counters(0, overflow, other);
    if (other != 0)
      mhn_log::error($sformatf("CNT_BINV_OTHER %0d with the victim directory on", other));
    env.finish($sformatf(
               "%0d victim entries, %0d slots draining, %0d demotions waited, CNT_BINV_OVF %0d",
               NUM_VIC,
               NUM_BINV,
               Misses,
               overflow
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Random traffic on hot sets with the victim enable bit toggled
// ----------------------------------------------------------------------------

class test_vic_random extends test_random;

  int toggle_period;
  bit toggle_on;
  bit toggle_running;
  bit victims_enabled;
  int toggles;

  function new(mhn_env env);
    super.new(env);
    toggle_period = 0;
    void'($value$plusargs("vic_toggle=%d", toggle_period));
  endfunction

  task toggler();
    toggle_running  = 1'b1;
    victims_enabled = 1'b1;
    while (toggle_on) begin
      int wait_for;
      wait_for = toggle_period + $urandom_range(toggle_period / 2, 0);
      for (int cycle = 0; cycle < wait_for && toggle_on; cycle++) env.wait_cycles(1);
      if (!toggle_on) break;
      victims_enabled = !victims_enabled;
      fork
        env.apbs[0].write(REG_CTRL, {31'h0, victims_enabled});
        env.apbs[1].write(REG_CTRL, {31'h0, victims_enabled});
      join
      toggles++;
    end
    toggle_running = 1'b0;
  endtask

  task start_toggler();
    if (toggle_period <= 0) return;
    toggle_on = 1'b1;
    fork
      toggler();
    join_none
  endtask

  task stop_toggler();
    toggle_on = 1'b0;
    while (toggle_running) env.wait_cycles(1);
  endtask

  task run();
    bit [31:0] overflow[TB_SLICES];
    bit [31:0] other   [TB_SLICES];
    bit [31:0] hits    [TB_SLICES];
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    start_toggler();
    for (int phase = 0; phase < 2; phase++) begin
      env.start_random(env.cfg.requests_per_core / 2);
      env.wait_quiet();
      stop_toggler();
      checkpoint();
      if (phase == 0) start_toggler();
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      check_binv_counters(slice, overflow[slice], other[slice]);
      read_reg(slice, REG_CNT_VIC_HIT, hits[slice]);
    end
    if (overflow[0] + other[0] + overflow[1] + other[1] == 0) begin
      mhn_log::error("no back-invalidation in a run aimed at overflowing sets");
    end
    env.finish($sformatf(
               "hot sets: %0d lines on %0d sets, VIC_EN toggled %0d times, back-invalidations overflow %0d/%0d other %0d/%0d, victim hits %0d/%0d",
               env.pool.size(),
               env.pool_sets.size(),
               toggles,
               overflow[0],
               overflow[1],
               other[0],
               other[1],
               hits[0],
               hits[1]
               ));
  endtask
endclass

class test_vic_backpressure extends test_vic_random;
  function new(mhn_env env);
    super.new(env);
    env.cfg.input_gap_pct    = 50;
    env.cfg.output_stall_pct = 60;
    env.cfg.axi_stall_pct    = 60;
    env.cfg.mesh_latency_max = 30;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Reset with back-invalidations in flight, and a request offered in the
// first cycle after reset
// ----------------------------------------------------------------------------

class test_vic_reset_mid extends mhn_victim_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req first;
    int          in_flight;
    int unsigned accepted_before;
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    for (int round = 0; round < 2; round++) begin
      int unsigned start;
      int          saved_min;
      int          saved_max;
      int          saved_gap;
      for (int slice = 0; slice < TB_SLICES; slice++) set_victim_enable(slice, 1'b0);
      env.start_random(env.cfg.requests_per_core);
      start = mhn_log::cycle;
      while (env.model.binv_in_flight(
          0
      ) + env.model.binv_in_flight(
          1
      ) == 0) begin
        env.wait_cycles(1);
        if (mhn_log::cycle - start > 40000) mhn_log::fatal("no back-invalidation to reset under");
      end
      in_flight = env.model.binv_in_flight(0) + env.model.binv_in_flight(1);
      env.reset();
      accepted_before          = env.req_accepted[0];

      // The request is on REQ from the release of reset until the scrub ends
      saved_min                = env.cfg.mesh_latency_min;
      saved_max                = env.cfg.mesh_latency_max;
      saved_gap                = env.cfg.input_gap_pct;
      env.cfg.mesh_latency_min = 0;
      env.cfg.mesh_latency_max = 0;
      env.cfg.input_gap_pct    = 0;
      first                    = env.cores[0].issue(REQ_READ_SHARED, fresh_line(0));
      env.wait_cycles(2);
      env.cfg.mesh_latency_min = saved_min;
      env.cfg.mesh_latency_max = saved_max;
      env.cfg.input_gap_pct    = saved_gap;
      env.wait_scrub();
      expect_reg(0, REG_CTRL, 32'hffff_ffff, 32'h1, "CTRL after reset");
      env.wait_done(first);
      if (first.err != ERR_OK || first.granted != ST_UC) begin
        mhn_log::error($sformatf(
                       "first request after reset ended with %s, granted %s",
                       first.err.name(),
                       first.granted.name()
                       ));
      end
      if (env.req_accepted[0] != accepted_before + 1 || env.last_req_line[0] != first.line) begin
        mhn_log::error("the request offered at the release of reset was not the only one taken");
      end else if (env.last_req_cycle[0] != env.req_open_cycle[0]) begin
        mhn_log::error($sformatf(
                       "request taken at cycle %0d, REQ open from cycle %0d",
                       env.last_req_cycle[0],
                       env.req_open_cycle[0]
                       ));
      end
      mhn_log::info($sformatf(
                    "round %0d: reset with %0d back-invalidations in flight", round, in_flight));
    end
    for (int slice = 0; slice < TB_SLICES; slice++) set_victim_enable(slice, 1'b0);
    env.start_random(env.cfg.requests_per_core / 2);
    env.wait_quiet();
    checkpoint();
    env.finish("two resets with back-invalidations in flight, a request offered at each release");
  endtask
endclass

// ----------------------------------------------------------------------------
// R4 and R13: overflow back-invalidations with the victim directory on and
// off, on one footprint at 60% mean set occupancy with steady churn
// ----------------------------------------------------------------------------

class test_ovf_ratio extends mhn_test;
  // 64 cores x 307 lines = 19,648 lines, 60.0% of the 32,768 ways of slice 0
  localparam int LinesPerCore = 307;
  localparam int Window = 2;
  localparam real Target = 0.2;

  int churn_per_core;
  int placement;

  function new(mhn_env env);
    super.new(env);
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 4;
    env.cfg.mem_latency_min  = 10;
    env.cfg.mem_latency_max  = 20;
    churn_per_core           = 100;
    placement                = 0;
    void'($value$plusargs("churn=%d", churn_per_core));
    void'($value$plusargs("placement=%d", placement));
  endfunction

  // The address stream depends only on the placement, the core and the step,
  // not on the simulator seed, so both runs see the same lines in the same
  // order at every core. Placement 0 is the stream of the CI list.
  function line_addr_t stream_line(int core, int step);
    bit [63:0] mixed;
    mixed = {16'(placement), 16'(core), 32'(step)} + 64'h9e37_79b9_7f4a_7c15;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mhn_addr::line_of(mhn_addr::make_pa(mixed[25:0], mixed[36:26], 0));
  endfunction

  function int tracked_lines();
    int count;
    count = 0;
    foreach (env.model.lines[line]) begin
      if (mhn_addr::slice_of_line(line) == 0 && env.model.lines[line].state.fmt != FMT_INV) count++;
    end
    return count;
  endfunction

  // Each core reads its next line while fewer than Window requests are open,
  // and past its share evicts its oldest line that is still held
  task drive(int first_step, int last_step);
    int          next_step[NUM_CORES];
    mhn_core_req fills    [NUM_CORES] [$];
    bit          busy;
    foreach (next_step[core]) next_step[core] = first_step;
    if (first_step > 0) begin
      foreach (env.cores[core]) begin
        for (int step = first_step - LinesPerCore; step < first_step; step++) begin
          mhn_core_req held;
          held      = new();
          held.line = stream_line(core, step);
          held.done = 1'b1;
          fills[core].push_back(held);
        end
      end
    end
    busy = 1'b1;
    while (busy) begin
      env.wait_cycles(1);
      busy = 1'b0;
      foreach (env.cores[core]) begin
        mhn_core    handle;
        line_addr_t line;
        handle = env.cores[core];
        if (next_step[core] >= last_step) continue;
        busy = 1'b1;
        if (handle.outstanding() + handle.directed.size() >= Window) continue;
        if (fills[core].size() >= LinesPerCore && !fills[core][0].done) continue;
        line = stream_line(core, next_step[core]);
        fills[core].push_back(handle.queue_request(REQ_READ_SHARED, line));
        next_step[core]++;
        if (fills[core].size() > LinesPerCore) begin
          mhn_core_req oldest;
          oldest = fills[core].pop_front();
          if (handle.state_of(oldest.line) inside {CS_S, CS_E}) begin
            void'(handle.queue_request(REQ_EVICT, oldest.line));
          end
        end
      end
    end
    env.wait_quiet();
  endtask

  task one_run(bit enable, output int unsigned count, output int unsigned fill_cycles,
               output int unsigned churn_cycles, output real occupancy, output int high_water);
    bit [31:0] overflow_start;
    bit [31:0] other_start;
    bit [31:0] overflow_end;
    bit [31:0] other_end;
    int unsigned start;
    env.reset();
    env.wait_scrub();
    set_victim_enable(0, enable);
    env.binv_busy_max[0] = 0;
    env.binv_monitor     = 1'b1;

    start                = mhn_log::cycle;
    drive(0, LinesPerCore);
    fill_cycles = mhn_log::cycle - start;
    check_binv_counters(0, overflow_start, other_start);

    start = mhn_log::cycle;
    drive(LinesPerCore, LinesPerCore + churn_per_core);
    churn_cycles = mhn_log::cycle - start;
    occupancy    = real'(tracked_lines()) / real'(NUM_SETS * NUM_WAYS);
    check_binv_counters(0, overflow_end, other_end);
    env.binv_monitor = 1'b0;
    high_water       = env.binv_busy_max[0];
    count            = (overflow_end + other_end) - (overflow_start + other_start);
    if (enable && other_end != 0) begin
      mhn_log::error($sformatf("CNT_BINV_OTHER %0d with VIC_EN set", other_end));
    end
    if (!enable && overflow_end != 0) begin
      mhn_log::error($sformatf("CNT_BINV_OVF %0d with VIC_EN clear", overflow_end));
    end
    mhn_log::info($sformatf(
                  "VIC_EN %0d: fill %0d cycles with %0d back-invalidations, churn %0d cycles with %0d, occupancy at the end %0.3f, slot high-water mark %0d",
                  enable,
                  fill_cycles,
                  overflow_start + other_start,
                  churn_cycles,
                  count,
                  occupancy,
                  high_water
                  ));
    checkpoint();
    env.model.final_check();
  endtask

  task run();
    int unsigned count     [2];
    int unsigned fill      [2];
    int unsigned churn     [2];
    real         occupancy [2];
    int          high_water[2];
    real         ratio;
    boot();
    one_run(1'b1, count[1], fill[1], churn[1], occupancy[1], high_water[1]);
    one_run(1'b0, count[0], fill[0], churn[0], occupancy[0], high_water[0]);
    if (count[0] == 0) begin
      mhn_log::error("no back-invalidation with the victim directory off, so no ratio");
      ratio = 0.0;
    end else begin
      ratio = real'(count[1]) / real'(count[0]);
      if (ratio > Target) begin
        mhn_log::error($sformatf(
                       "overflow ratio above the target of %0.2f, %0.3f (%0d / %0d)",
                       Target,
                       ratio,
                       count[1],
                       count[0]
                       ));
      end
    end
    env.finish($sformatf(
               "overflow: %0d lines per core on 64 cores, placement %0d, churn %0d per core; back-invalidations in churn on %0d, off %0d, ratio %0.3f (target %0.2f); slot high-water on %0d, off %0d; cycles fill %0d/%0d churn %0d/%0d; occupancy %0.3f/%0.3f",
               LinesPerCore,
               placement,
               churn_per_core,
               count[1],
               count[0],
               ratio,
               Target,
               high_water[1],
               high_water[0],
               fill[1],
               fill[0],
               churn[1],
               churn[0],
               occupancy[1],
               occupancy[0]
               ));
  endtask
endclass
