// ============================================================================
// tb_mhn_dir_bank.svh : Banked row array tests of the directory bench
// ============================================================================

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  localparam int BankBase = 96;

  int bank_cycle;
  int bank_first_accept [NUM_TRK];
  int bank_first_answer [NUM_TRK];
  int bank_replay_count [NUM_TRK];
  int bank_replays;
  int bank_held;
  int bank_accepts;
  int bank_first_cycle;
  int bank_last_cycle;
  int bank_longest_gap;
  int bank_starts;

  initial bank_cycle = 0;

  function automatic void bank_window();
    for (int index = 0; index < NUM_TRK; index++) begin
      bank_first_accept[index] = -1;
      bank_first_answer[index] = -1;
      bank_replay_count[index] = 0;
    end
    bank_replays     = 0;
    bank_held        = 0;
    bank_accepts     = 0;
    bank_first_cycle = -1;
    bank_last_cycle  = -1;
    bank_longest_gap = 0;
    bank_starts      = 0;
  endfunction

  function automatic int bank_of(int set);
    return set % NUM_DIR_BANKS;
  endfunction

  // A start may not take a busy slot, nor a location that a busy slot pins
  function automatic void bank_check_start();
    bank_starts++;
    check_count++;
    if (binv_dir_busy[dir_binv_start.slot]) begin
      fail($sformatf("back-invalidation started in busy slot %0d", dir_binv_start.slot));
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (!binv_dir_busy[slot]) continue;
      if (binv_dir_pin[slot].loc.in_vic != !dir_binv_start.in_place) continue;
      if (binv_dir_pin[slot].loc.index != dir_binv_start.loc.index) continue;
      if (dir_binv_start.in_place && binv_dir_pin[slot].set != line_set(dir_binv_start.line)) begin
        continue;
      end
      fail($sformatf("back-invalidation of %s %0d started while slot %0d drains it",
                     dir_binv_start.in_place ? "way" : "entry", dir_binv_start.loc.index, slot));
    end
  endfunction

  always @(posedge clk) begin
    if (engine_on && rst_n) begin
      bank_cycle++;
      if (trk_dir_req_valid && trk_dir_req.op == DIR_OP_LOOKUP) begin
        if (dir_trk_req_ready) begin
          if (bank_last_cycle >= 0 && bank_cycle - bank_last_cycle > bank_longest_gap) begin
            bank_longest_gap = bank_cycle - bank_last_cycle;
          end
          bank_accepts++;
          if (bank_first_cycle < 0) bank_first_cycle = bank_cycle;
          bank_last_cycle = bank_cycle;
          if (bank_first_accept[trk_dir_req.trk] < 0) begin
            bank_first_accept[trk_dir_req.trk] = bank_cycle;
          end
        end else begin
          bank_held++;
        end
      end
      if (dir_trk_rsp_valid && !dir_trk_rsp.client_ack && bank_first_answer[dir_trk_rsp.trk] < 0) begin
        bank_first_answer[dir_trk_rsp.trk] = bank_cycle;
      end
      if (dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_REPLAY) begin
        bank_replays++;
        if (!dir_trk_rsp.client_ack) bank_replay_count[dir_trk_rsp.trk]++;
        count_event("bank_replay");
      end
      if (dir_binv_start_valid) bank_check_start();
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic real bank_rate();
    if (bank_accepts == 0) return 0.0;
    return real'(bank_accepts) / real'(bank_last_cycle - bank_first_cycle + 1);
  endfunction

  // Two lookups offered so that the first is accepted first
  task automatic bank_pair(int first_trk, int first_set, int first_tag, int second_trk,
                           int second_set, int second_tag);
    present_pointer = first_trk;
    start(first_trk, first_set, first_tag, REQ_READ_UNIQUE, first_trk);
    start(second_trk, second_set, second_tag, REQ_READ_UNIQUE, second_trk);
    wait_tracker(first_trk);
    wait_tracker(second_trk);
    check_count++;
    if (bank_first_accept[second_trk] - bank_first_accept[first_trk] != 1) begin
      fail($sformatf("lookups of sets %0d and %0d accepted %0d cycles apart, not back to back",
                     first_set, second_set,
                     bank_first_accept[second_trk] - bank_first_accept[first_trk]));
    end
  endtask

  task automatic bank_fresh(string name);
    $display("%s", name);
    reset_and_scrub(3, 1'b0);
    bank_window();
  endtask

  // ==========================================================================
  // Streams of lookups
  // ==========================================================================

  // Misses offered every cycle, set number first_set + step * index, or
  // alternating between two neighbouring sets when step is zero. With step
  // -1 the bank changes every four lookups, so that no lookup meets the row
  // write of the one accepted four cycles before it in any build.
  task automatic bank_stream(string name, int first_set, int step, int count, real min_rate);
    bank_window();
    lock_hold_max   = 0;
    present_pointer = 0;
    for (int index = 0; index < count; index++) begin
      int set;
      if (step == 0) set = first_set + (index % 2);
      else if (step < 0) set = first_set + NUM_DIR_BANKS * index + (index / 4) % NUM_DIR_BANKS;
      else set = first_set + step * index;
      start_job(index, make_line(set % NUM_SETS, 700 + index), REQ_READ_SHARED, index % 64, 1'b0);
    end
    drain();
    $display("stream %s: %0d lookups in %0d cycles, %0.3f a cycle, longest gap %0d, %0d replays",
             name, bank_accepts, bank_last_cycle - bank_first_cycle + 1, bank_rate(),
             bank_longest_gap, bank_replays);
    check_count++;
    for (int index = 0; index < count; index++) begin
      if (bank_first_accept[index] < 0) fail($sformatf("stream %s: lookup %0d never accepted", name, index));
    end
    if (bank_rate() < min_rate) begin
      fail($sformatf("stream %s: %0.3f lookups a cycle, at least %0.2f expected", name,
                     bank_rate(), min_rate));
    end
  endtask

  task automatic test_bank_stream();
    int count;
    count = (NUM_TRK < 32) ? NUM_TRK : 32;
    // Consecutive sets take one lookup a cycle wherever the lookup four
    // ahead is in another bank, which two banks do not give
    bank_stream("spread banks", BankBase, -1, count, 1.0);
    bank_stream("consecutive sets", BankBase + 8 * NUM_DIR_BANKS, 1, count,
                (NUM_DIR_BANKS >= 8) ? 1.0 : 0.45);
    bank_stream("same bank", BankBase + 1, NUM_DIR_BANKS, count, 0.45);
    bank_stream("neighbouring sets", BankBase + 2, 0, count, 0.0);
    bank_stream("one set", BankBase + 3, NUM_SETS, count, 0.0);
    $display("stream: spread banks again with kills");
    kill_percent = 30;
    bank_stream("spread banks with kills", BankBase + 2, -1, count, 0.0);
    kill_percent = 0;
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // A lookup whose bank is written in the next cycle
  // ==========================================================================

  // The second lookup is offered 1 to 8 cycles after the first is accepted.
  // In its own bank exactly one offset meets the first one's row write.
  task automatic bank_offsets(bit same_bank, output int held_total, output int held_most);
    held_total = 0;
    held_most  = 0;
    for (int offset = 0; offset < 8; offset++) begin
      int first_set;
      int second_set;
      first_set  = BankBase + 4 * NUM_DIR_BANKS * offset;
      second_set = first_set + (same_bank ? NUM_DIR_BANKS : 1);
      bank_window();
      start(0, first_set, 800 + offset, REQ_READ_SHARED, 1);
      while (trk_state[0] != TrkInflight) cycle();
      repeat (offset) cycle();
      start(1, second_set, 800 + offset, REQ_READ_SHARED, 2);
      wait_tracker(0);
      wait_tracker(1);
      drain();
      if (trace) $display("offset %0d: held %0d", offset, bank_held);
      held_total += bank_held;
      if (bank_held > held_most) held_most = bank_held;
    end
  endtask

  task automatic test_bank_write_next();
    int held_total;
    int held_most;
    $display("write next: second lookup in the bank of the first");
    bank_offsets(1'b1, held_total, held_most);
    $display("write next: same bank held %0d cycles in all, at most %0d at one offset",
             held_total, held_most);
    check_count++;
    if (held_total == 0) fail("no lookup was held for the row write of its bank");
    if (held_most > 1) fail($sformatf("a lookup was held %0d cycles behind one write", held_most));
    $display("write next: second lookup in the other bank");
    bank_offsets(1'b0, held_total, held_most);
    $display("write next: other bank held %0d cycles", held_total);
    if (held_total != 0) fail("a lookup was held for the write of another bank");
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // B1: consecutive misses in full sets of two banks
  // ==========================================================================

  // Full sets A and B in neighbouring banks, and a spare set whose lines
  // take every victim entry but spare_free
  task automatic bank_full_sets(int set_a, int set_b, int spare, int spare_free);
    fill(0, set_a, 3000, NUM_WAYS);
    fill(0, set_b, 3100, NUM_WAYS);
    fill(0, spare, 3200, NUM_WAYS + free_entries() - spare_free);
    check_count++;
    if (free_entries() != spare_free) fail($sformatf("%0d free victim entries", free_entries()));
  endtask

  task automatic test_bank_b1_entry();
    int set_a;
    int set_b;
    int spare;
    set_a = BankBase;
    set_b = BankBase + 1;
    spare = BankBase + 2;

    bank_fresh("b1 entry: two demotions back to back, one free victim entry");
    bank_full_sets(set_a, set_b, spare, 1);
    hold_clears = 1'b1;
    bank_window();
    bank_pair(1, set_a, 3050, 2, set_b, 3150);
    expect_result(1, ResDone, 0);
    expect_result(2, ResParkOwner);
    if (free_entries() != 0) fail("the last free entry was not taken");
    $display("b1 entry: second lookup replayed %0d times", bank_replay_count[2]);
    release_all();
    drain();
    check_rows(1'b1);

    bank_fresh("b1 entry: two demotions back to back, two free victim entries");
    bank_full_sets(set_a, set_b, spare, 2);
    bank_window();
    bank_pair(1, set_a, 3050, 2, set_b, 3150);
    expect_result(1, ResDone, 0);
    expect_result(2, ResDone, 0);
    if (free_entries() != 0) fail("the two demotions did not take both free entries");
    if (bank_replay_count[2] != 0) fail("the second demotion replayed with a second entry free");
    release_all();
    drain();
    check_rows(1'b1);

    bank_fresh("b1 entry: eight back-to-back demotions into three free entries");
    for (int index = 0; index < 8; index++) fill(0, BankBase + 16 + index, 3000, NUM_WAYS);
    fill(0, spare, 3200, NUM_WAYS + free_entries() - 3);
    hold_clears     = 1'b1;
    present_pointer = 1;
    bank_window();
    for (int index = 0; index < 8; index++) start(1 + index, BankBase + 16 + index, 3500, REQ_READ_UNIQUE, index);
    for (int index = 0; index < 8; index++) wait_tracker(1 + index);
    // The three accepted first demote, and the other five back-invalidate
    for (int index = 0; index < 8; index++) begin
      int earlier;
      earlier = 0;
      for (int other = 0; other < 8; other++) begin
        if (bank_first_accept[1+other] < bank_first_accept[1+index]) earlier++;
      end
      if (earlier < 3) expect_result(1 + index, ResDone, 0);
      else expect_result(1 + index, ResParkOwner);
    end
    $display("b1 entry: %0d replays in the burst", bank_replays);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // The second miss has a corrected row, so its D3 holds one cycle while
  // the claim of the miss ahead is still the one it must check against
  task automatic test_bank_b1_corrected();
    int set_a;
    int set_b;
    int spare;
    set_a = BankBase;
    set_b = BankBase + 1;
    spare = BankBase + 2;
    for (int free = 1; free <= 2; free++) begin
      bank_fresh($sformatf("b1 corrected: second miss on a corrected row, %0d free entries", free));
      bank_full_sets(set_a, set_b, spare, free);
      inject(set_b, 5, FaultSingle);
      hold_clears = 1'b1;
      bank_window();
      bank_pair(1, set_a, 3050, 2, set_b, 3150);
      expect_result(1, ResDone, 0);
      if (free == 1) expect_result(2, ResParkOwner);
      else expect_result(2, ResDone, 0);
      if (free_entries() != 0) fail("a free victim entry was left");
      $display("b1 corrected: second miss replayed %0d times", bank_replay_count[2]);
      release_all();
      drain();
      check_rows(1'b1);
    end
  endtask

  // With the victim directory off both misses back-invalidate a way of
  // their own set in place, so only the slot can collide
  task automatic test_bank_b1_slot();
    int set_a;
    int set_b;
    int spare;
    set_a = BankBase;
    set_b = BankBase + 1;
    spare = BankBase + 2;
    for (int busy = NUM_BINV - 1; busy >= NUM_BINV - 2; busy--) begin
      bank_fresh($sformatf("b1 slot: in-place back-invalidations, %0d slots free", NUM_BINV - busy));
      bank_full_sets(set_a, set_b, spare, NUM_VIC);
      set_enable(1'b0);
      hold_clears = 1'b1;
      for (int index = 0; index < busy; index++) begin
        op(3 + index, spare, 4000 + index, REQ_READ_SHARED, index, 1'b0, ResParkOwner);
      end
      bank_window();
      bank_pair(1, set_a, 3050, 2, set_b, 3150);
      expect_result(1, ResParkOwner);
      if (trk_last_slot[1] != busy) fail($sformatf("first miss took slot %0d", trk_last_slot[1]));
      if (busy == NUM_BINV - 1) begin
        expect_result(2, ResPark);
      end else begin
        expect_result(2, ResParkOwner);
        if (trk_last_slot[2] != busy + 1) begin
          fail($sformatf("second miss took slot %0d", trk_last_slot[2]));
        end
        if (bank_replay_count[2] != 0) fail("the second miss replayed with a second slot free");
      end
      $display("b1 slot: second miss replayed %0d times", bank_replay_count[2]);
      set_enable(1'b1);
      release_all();
      drain();
      check_rows(1'b1);
    end
  endtask

  task automatic test_bank_b1_target();
    int set_a;
    int set_b;
    int spare;
    set_a = BankBase;
    set_b = BankBase + 1;
    spare = BankBase + 2;
    bank_fresh("b1 target: full victim directory, both misses want the PLRU entry");
    bank_full_sets(set_a, set_b, spare, 0);
    hold_clears = 1'b1;
    bank_window();
    bank_pair(1, set_a, 3050, 2, set_b, 3150);
    expect_result(1, ResParkOwner);
    expect_result(2, ResParkOwner);
    check_count++;
    if (slots[trk_last_slot[1]].index == slots[trk_last_slot[2]].index) begin
      fail($sformatf("both misses back-invalidate entry %0d", slots[trk_last_slot[1]].index));
    end
    if (bank_starts != 2) fail($sformatf("%0d back-invalidation starts", bank_starts));
    $display("b1 target: entries %0d and %0d, second miss replayed %0d times",
             slots[trk_last_slot[1]].index, slots[trk_last_slot[2]].index, bank_replay_count[2]);

    $display("b1 target: the owners replay into their entries");
    release_all();
    await_answer(1, ResDone);
    await_answer(2, ResDone);
    drain();
    check_rows(1'b1);

    bank_fresh("b1 target: victim directory off, two misses back-invalidate ways in place");
    bank_full_sets(set_a, set_b, spare, 0);
    set_enable(1'b0);
    hold_clears = 1'b1;
    bank_window();
    bank_pair(1, set_a, 3060, 2, set_b, 3160);
    expect_result(1, ResParkOwner);
    expect_result(2, ResParkOwner);
    set_enable(1'b1);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // B2: a row with an error and lookups behind it
  // ==========================================================================

  // The faulty lookup is accepted first, and three lookups follow in the
  // next three cycles, so that they stand in D2, D1 and D0 when it holds
  task automatic bank_behind(string name, int kind, int fault_set, int behind[3]);
    $display("b2 %s", name);
    fill(0, fault_set, 900, 6);
    foreach (behind[index]) fill(0, behind[index], 900, 6);
    inject(fault_set, 2, kind);
    bank_window();
    present_pointer = 1;
    start(1, fault_set, 950, REQ_READ_SHARED, 1);
    foreach (behind[index]) start(2 + index, behind[index], 951 + index, REQ_READ_SHARED, 2 + index);
    for (int index = 1; index <= 4; index++) wait_tracker(index);
    for (int index = 1; index <= 4; index++) expect_result(index, ResDone);
    check_count++;
    for (int index = 2; index <= 4; index++) begin
      if (behind[index-2] == fault_set) continue;
      if (bank_first_accept[index] - bank_first_accept[index-1] != 1) begin
        fail($sformatf("b2 %s: lookup %0d was not accepted right behind lookup %0d", name, index,
                       index - 1));
      end
    end
    // A lookup held or cancelled behind the second pass is answered late
    begin
      int slowest;
      slowest = 0;
      for (int index = 2; index <= 4; index++) begin
        if (bank_first_answer[index] - bank_first_accept[index] > slowest) begin
          slowest = bank_first_answer[index] - bank_first_accept[index];
        end
      end
      if (slowest > FastLatency) count_event("bank_behind_delayed");
      $display("b2 %s: %0d replays, slowest first answer behind %0d cycles after its accept", name,
               bank_replays, slowest);
    end
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  task automatic bank_behind_all(int kind);
    int base;
    int same[3];
    int other[3];
    int mixed[3];
    for (int round = 0; round < 2; round++) begin
      base = BankBase + 64 * round;
      // Same bank, other banks, and a mix with the faulty set itself last
      same  = '{base + NUM_DIR_BANKS, base + 2 * NUM_DIR_BANKS, base + 3 * NUM_DIR_BANKS};
      other = '{base + 1 + 4 * NUM_DIR_BANKS, base + 3 + 4 * NUM_DIR_BANKS,
                base + 5 + 4 * NUM_DIR_BANKS};
      mixed = '{base + 1 + 8 * NUM_DIR_BANKS, base + 8 * NUM_DIR_BANKS + NUM_DIR_BANKS,
                base + 8 * NUM_DIR_BANKS};
      bank_behind("same bank", kind, base, same);
      bank_behind("other banks", kind, base + 4 * NUM_DIR_BANKS, other);
      bank_behind("mixed, own set last", kind, base + 8 * NUM_DIR_BANKS, mixed);
    end
  endtask

  task automatic test_bank_b2(int kind);
    bank_behind_all(kind);
    expect_event("bank_behind_delayed");
  endtask

  // ==========================================================================
  // Purge under one lookup a cycle
  // ==========================================================================

  task automatic test_bank_purge();
    int    lookups;
    int    purge_start;
    int    accepted;
    $display("purge stream: lines of core %0d in every bank", PurgeCore);
    for (int index = 0; index < 4 * NUM_DIR_BANKS; index++) begin
      make_pattern_line(0, BankBase + index, 100, index);
      make_pattern_line(0, BankBase + index, 101, index + 1);
    end
    kill_percent  = 5;
    lock_hold_max = 6;
    ack_percent   = 30;
    ack_hold_max  = 10;
    bank_window();
    start_purge(PurgeCore);
    purge_start = cycle_count;
    lookups     = 0;
    while (purge_running) begin
      cycle();
      for (int attempt = 0; attempt < 2; attempt++) begin
        int      trk;
        int      set;
        int      source;
        line_t   line;
        trk = free_tracker();
        if (trk < 0) break;
        set  = BankBase + $urandom_range(4 * NUM_DIR_BANKS - 1);
        line = make_line(set, 100 + $urandom_range(3));
        if (line_busy(line)) continue;
        source = $urandom_range(63);
        if (source == PurgeCore) source = OtherCore;
        start_job(trk, line, ($urandom_range(3) == 0) ? REQ_READ_UNIQUE : REQ_READ_SHARED,
                  source, 1'b0);
        lookups++;
        break;
      end
    end
    accepted = bank_accepts;
    $display("purge stream: %0d lookups accepted in %0d cycles beside %0d purge operations",
             accepted, cycle_count - purge_start, purge_count);
    check_count++;
    if (purge_most_waited != PurgeShare - 1) begin
      fail($sformatf("the purge waited behind at most %0d grants, the full share is %0d",
                     purge_most_waited, PurgeShare - 1));
    end
    kill_percent = 0;
    drain();
    check_purged(PurgeCore);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // Reset with every stage full
  // ==========================================================================

  task automatic test_bank_reset();
    int count;
    count = (NUM_TRK < 32) ? NUM_TRK : 32;
    for (int round = 0; round < 3; round++) begin
      $display("reset: lookups in every stage, round %0d", round);
      lock_hold_max   = 4;
      present_pointer = 0;
      for (int index = 0; index < count; index++) begin
        start_job(index, make_line(BankBase + 8 * round + index, 700), REQ_READ_UNIQUE, index,
                  1'b0);
      end
      // Four lookups accepted and unanswered fill D0 to D3, and the D4 write
      // of the one before them is under way
      begin
        int responses;
        int waited;
        responses = response_count;
        waited    = 0;
        while (!(accepted_now && inflight.size() >= 4 && response_count > responses) &&
               waited < 200) begin
          cycle();
          waited++;
        end
        check_count++;
        if (waited < 200) count_event("bank_reset_full");
        else fail("the pipeline never held a lookup in every stage");
      end
      reset_and_scrub(2 + round, 1'b1);
      bank_window();
      test_bank_stream_short(round);
    end
  endtask

  task automatic test_bank_stream_short(int round);
    int count;
    count = (NUM_TRK < 16) ? NUM_TRK : 16;
    lock_hold_max   = 0;
    present_pointer = 0;
    for (int index = 0; index < count; index++) begin
      start_job(index, make_line(BankBase + 8 * round + index, 700), REQ_READ_SHARED, index,
                1'b0);
    end
    drain();
    check_rows(1'b1);
  endtask
