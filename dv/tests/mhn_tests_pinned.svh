// ============================================================================
// mhn_tests_pinned.svh  Full victim directory with no entry to take
// ============================================================================

// Every victim entry is draining or locked by a read in flight, and misses
// that need an entry wait. The locked entries are taken by reads placed
// straight into the victim directory while every way of their set was
// locked. The ways take 16 locks, so the layout build has room for only
// NUM_VIC - NUM_BINV locked entries and every slot drains. The full build
// can lock more, and +draining=N leaves slots idle with no entry to start.
class test_vic_all_pinned extends mhn_victim_test;
  localparam int Limit = 20000;

  int          held_cores  [$];
  line_addr_t  held_lines  [$];
  mhn_core_req held_reads  [$];

  int          drain_count;
  int          lock_count;

  function new(mhn_env env);
    super.new(env);
    drain_count = NUM_BINV;
    void'($value$plusargs("draining=%d", drain_count));
    lock_count = NUM_VIC - drain_count;
  endfunction

  // A read whose CompAck the core keeps until release_ack
  function mhn_core_req held_read(int core, line_addr_t line);
    env.cores[core].hold_ack(line);
    return env.cores[core].queue_request(REQ_READ_SHARED, line);
  endfunction

  task wait_acks_held(int cores[$], mhn_core_req reads[$], string what);
    int unsigned start;
    start = mhn_log::cycle;
    foreach (reads[index]) begin
      while (!env.cores[cores[index]].ack_is_held(
          reads[index].line
      )) begin
        if (reads[index].done) begin
          mhn_log::error(
              $sformatf(
              "%s: read of %s done with its CompAck held", what, mhn_addr::str(reads[index].line)));
          break;
        end
        if (mhn_log::cycle - start > Limit) begin
          env.report_stuck();
          mhn_log::fatal($sformatf(
                         "%s: %0d of %0d reads have their data after %0d cycles",
                         what,
                         index,
                         reads.size(),
                         Limit
                         ));
        end
        env.wait_cycles(1);
      end
    end
  endtask

  task wait_snoops_held(int owners[$], line_addr_t lines[$], int count);
    int unsigned start;
    int          held;
    start = mhn_log::cycle;
    forever begin
      held = 0;
      foreach (lines[index]) held += env.cores[owners[index]].snoops_waiting(lines[index]);
      if (held >= count) break;
      if (mhn_log::cycle - start > Limit) begin
        env.report_stuck();
        mhn_log::fatal(
            $sformatf(
            "%0d of %0d back-invalidation snoops held after %0d cycles", held, count, Limit));
      end
      env.wait_cycles(1);
    end
  endtask

  // Victim directory as the backdoor shows it, to confirm the state reached
  task count_entries(output int free_entries, output int draining);
    free_entries = 0;
    draining     = 0;
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_entry_t entry;
      dir_access.read_victim(0, index, entry);
      if (entry.vstate == VIC_FREE) free_entries++;
      if (entry.vstate == VIC_DRAINING) draining++;
    end
  endtask

  task run();
    int                 sets         [$];
    line_addr_t         drain_lines  [$];
    line_addr_t         way_lines    [$];
    line_addr_t         final_lines  [$];
    int                 drain_owners [$];
    int                 lock_cores   [$];
    mhn_core_req        locks        [$];
    mhn_core_req        misses       [$];
    mhn_core_req        lates        [$];
    int                 late_count;
    int                 done_early;
    int                 refused;
    int unsigned        longest;
    mhn_core_req        behind       [$];
    line_addr_t         locked_line;
    int                 order        [$];
    int                 binv_base;
    int                 free_entries;
    int                 draining;
    int                 held_for;
    int                 in_entries;
    int                 core;
    bit          [31:0] overflow;
    bit          [31:0] other;
    boot();
    if (drain_count < 1 || drain_count > NUM_BINV ||
        lock_count > NUM_TRK - NUM_WAYS + ((NUM_WAYS < NUM_ACK) ? NUM_WAYS : NUM_ACK)) begin
      mhn_log::fatal(
          $sformatf(
          "%0d draining and %0d locked entries do not fit this build", drain_count, lock_count));
    end
    distinct_sets(3, sets);

    // Set 0 leaves drain_count lines in the victim directory, set 2 is full for
    // the last miss, and the ways of set 1 are shared lines
    own_lines(0, sets[0], 0, NUM_WAYS + drain_count, 1'b0, drain_lines);
    own_lines(0, sets[2], NUM_WAYS + drain_count, NUM_WAYS, 1'b0, final_lines);
    own_lines(0, sets[1], 2 * NUM_WAYS + drain_count, NUM_WAYS, 1'b0, way_lines);
    share_lines(way_lines, 0);
    checkpoint();

    // Every way of set 1 locked by a read whose CompAck is held
    foreach (way_lines[index]) begin
      core = free_reader(way_lines[index], 3 * index + 1);
      lock_cores.push_back(core);
      locks.push_back(held_read(core, way_lines[index]));
    end
    wait_acks_held(lock_cores, locks, "way locks");

    // Misses of set 1 find no eligible way and go straight into the free
    // victim entries, where they stay locked while memory holds their data
    env.mems[0].hold_reads = 1'b1;
    for (int index = 0; index < lock_count; index++) begin
      core = (5 * index + 2) % NUM_CORES;
      held_cores.push_back(core);
      held_lines.push_back(fresh_line(0, sets[1]));
      held_reads.push_back(held_read(core, held_lines[index]));
    end
    begin
      int unsigned start;
      start = mhn_log::cycle;
      while (env.mems[0].reads.size() < lock_count) begin
        if (mhn_log::cycle - start > Limit) begin
          env.report_stuck();
          mhn_log::fatal($sformatf(
                         "%0d of %0d memory reads after %0d cycles",
                         env.mems[0].reads.size(),
                         lock_count,
                         Limit
                         ));
        end
        env.wait_cycles(1);
      end
    end
    count_entries(free_entries, draining);
    if (free_entries != 0) begin
      mhn_log::error($sformatf("%0d victim entries free after the straight placements", free_entries
                     ));
    end

    // The way locks go in random order, then the held reads take their data
    // and keep their entries through CompAck entries or trackers
    order.delete();
    foreach (locks[index]) order.push_back(index);
    order.shuffle();
    foreach (order[index]) begin
      env.cores[lock_cores[order[index]]].release_ack(locks[order[index]].line);
      env.wait_cycles($urandom_range(30, 0));
    end
    wait_all(locks, Limit);
    env.wait_cycles(200);
    env.mems[0].hold_reads = 1'b0;
    wait_acks_held(held_cores, held_reads, "entry locks");

    // Every CompAck entry is free again, so the first NUM_ACK reads to take
    // their data hand over to one and leave their trackers
    in_entries = 0;
    foreach (held_reads[index]) in_entries += int'(dbid_is_ack(dbid_t'(held_reads[index].dbid)));
    if (in_entries != ((lock_count < NUM_ACK) ? lock_count : NUM_ACK)) begin
      mhn_log::error($sformatf(
                     "%0d of %0d entry locks held by CompAck entries", in_entries, held_reads.size()
                     ));
    end

    // Every other entry drains, with its owner's snoop answer held
    foreach (drain_lines[index]) begin
      drain_owners.push_back(owner_of(drain_lines[index]));
      env.cores[drain_owners[index]].hold_snoops(drain_lines[index]);
    end
    binv_base = env.model.binv_starts[0];
    for (int index = 0; index < drain_count; index++) begin
      misses.push_back(env.cores[(7*index+3)%NUM_CORES].queue_request(
                       REQ_READ_UNIQUE, fresh_line(0, sets[$urandom_range(1, 0)])));
    end
    wait_binv_starts(0, binv_base + drain_count, Limit);
    wait_snoops_held(drain_owners, drain_lines, drain_count);
    count_entries(free_entries, draining);
    if (free_entries != 0 || draining != drain_count || env.model.binv_in_flight(
            0
        ) != drain_count) begin
      mhn_log::error($sformatf(
                     "%0d entries free, %0d draining and %0d slots in flight, expected 0, %0d, %0d",
                     free_entries,
                     draining,
                     env.model.binv_in_flight(
                         0
                     ),
                     drain_count,
                     drain_count
                     ));
    end

    // Misses of further lines to full sets have no entry to take; the first
    // goes to the set that no earlier step touched since its fill
    late_count = $urandom_range(4, 1);
    for (int index = 0; index < late_count; index++) begin
      lates.push_back(env.cores[NUM_CORES-1-index].queue_request(
                      REQ_READ_UNIQUE, fresh_line(0, sets[index==0?2 : $urandom_range(2, 0)])));
    end

    // Reads of a locked line and of the last drained line wait behind them
    locked_line = held_lines[$urandom_range(held_lines.size()-1, 0)];
    behind.push_back(env.cores[free_reader(locked_line, NUM_CORES/2)].queue_request(
                     REQ_READ_SHARED, locked_line));
    behind.push_back(env.cores[free_reader(env.model.last_binv_line[0], NUM_CORES/4)].queue_request(
                     REQ_READ_SHARED, env.model.last_binv_line[0]));
    held_for = $urandom_range(900, 400);
    env.wait_cycles(held_for);
    done_early = count_done(lates) + count_done(misses) + count_done(held_reads) +
        count_done(behind);
    if (done_early != 0) begin
      mhn_log::error($sformatf(
                     "%0d requests done while every victim entry was draining or locked", done_early
                     ));
    end

    // Fewer trackers are busy than the slice has, so each miss took one and
    // its lookup is one that waits
    refused = 0;
    foreach (lates[index]) refused += lates[index].retries;
    if (refused != 0) begin
      mhn_log::error($sformatf(
                     "misses refused %0d times with %0d trackers busy",
                     refused,
                     drain_count + held_reads.size() - in_entries
                     ));
    end
    if (env.model.binv_starts[0] != binv_base + drain_count) begin
      mhn_log::error($sformatf(
                     "%0d back-invalidations started, expected %0d",
                     env.model.binv_starts[0] - binv_base,
                     drain_count
                     ));
    end

    // Entry locks and snoop answers released in one random order
    order.delete();
    for (int index = 0; index < held_reads.size() + drain_lines.size(); index++) begin
      order.push_back(index);
    end
    order.shuffle();
    foreach (order[index]) begin
      if (order[index] < held_reads.size()) begin
        env.cores[held_cores[order[index]]].release_ack(held_lines[order[index]]);
      end else begin
        int drained;
        drained = order[index] - held_reads.size();
        env.cores[drain_owners[drained]].release_snoops(drain_lines[drained]);
      end
      env.wait_cycles($urandom_range(120, 0));
    end
    wait_all(held_reads, Limit);
    wait_all(misses, Limit);
    wait_all(lates, Limit);
    wait_all(behind, Limit);
    checkpoint();
    check_binv_counters(0, overflow, other);
    if (other != 0)
      mhn_log::error($sformatf("CNT_BINV_OTHER %0d with the victim directory on", other));
    longest = 0;
    foreach (lates[index]) begin
      if (lates[index].done_cycle - lates[index].issue_cycle > longest) begin
        longest = lates[index].done_cycle - lates[index].issue_cycle;
      end
    end
    env.finish($sformatf(
               "%0d victim entries, %0d draining and %0d locked, %0d misses waited up to %0d cycles, CNT_BINV_OVF %0d",
               NUM_VIC,
               drain_count,
               lock_count,
               late_count,
               longest,
               overflow
               ));
  endtask
endclass
