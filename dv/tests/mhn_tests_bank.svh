// ============================================================================
// mhn_tests_bank.svh  Banked directory tests at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// B1: back-to-back misses in full sets of two banks
// ----------------------------------------------------------------------------

class test_bank_b1 extends mhn_victim_test;
  int unsigned arrivals[$];
  bit          watching;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // REQ handshakes of slice 0 while the race runs
  task watch_arrivals();
    int unsigned seen;
    seen = env.req_accepted[0];
    while (watching) begin
      env.wait_cycles(1);
      while (seen != env.req_accepted[0]) begin
        arrivals.push_back(env.last_req_cycle[0]);
        seen++;
      end
    end
  endtask

  // Two misses from two cores, one in each full set, issued together
  task race(int set_a, int set_b, int first_core, string what);
    mhn_core_req handles[$];
    arrivals.delete();
    watching = 1'b1;
    fork
      watch_arrivals();
    join_none
    handles.push_back(env.cores[first_core].queue_request(REQ_READ_UNIQUE, fresh_line(0, set_a)));
    handles.push_back(env.cores[first_core+1].queue_request(REQ_READ_UNIQUE, fresh_line(0, set_b)));
    wait_all(handles);
    watching = 1'b0;
    env.wait_cycles(2);
    if (arrivals.size() != 2 || arrivals[1] != arrivals[0] + 1) begin
      mhn_log::error($sformatf(
                     "%s: the two misses reached slice 0 at cycles %p, not back to back", what,
                     arrivals));
    end
    checkpoint();
  endtask

  task run();
    int                 base;
    int                 sets    [$];
    line_addr_t         lines   [$];
    line_addr_t         held    [$];
    bit          [31:0] overflow;
    bit          [31:0] other;
    no_backpressure();
    env.cfg.mesh_latency_min = 2;
    env.cfg.mesh_latency_max = 2;
    env.cfg.cache_lines      = 16;
    env.cfg.silent_drop_pct  = 0;
    boot();

    // Neighbouring sets fall in neighbouring banks
    base = $urandom_range(NUM_SETS - 8, 0);
    for (int index = 0; index < 4; index++) sets.push_back(base + index);
    own_lines(0, sets[0], 0, NUM_WAYS, 1'b0, lines);
    own_lines(0, sets[0], 16, NUM_VIC - 1, 1'b0, lines);
    own_lines(0, sets[1], 3, NUM_WAYS, 1'b1, lines);
    own_lines(0, sets[2], 7, NUM_WAYS, 1'b0, lines);
    checkpoint();
    victim_lines(0, -1, held);
    if (held.size() != NUM_VIC - 1 || env.model.binv_starts[0] != 0) begin
      mhn_log::error($sformatf(
                     "set-up: %0d valid victim entries and %0d back-invalidations, expected %0d and 0",
                     held.size(), env.model.binv_starts[0], NUM_VIC - 1));
    end

    // One free entry: the first miss demotes into it, the second must
    // back-invalidate and never take the same entry
    race(sets[1], sets[2], 60, "last free entry");
    victim_lines(0, -1, held);
    if (env.model.binv_starts[0] != 1) begin
      mhn_log::error($sformatf("last free entry: %0d back-invalidations, expected 1",
                               env.model.binv_starts[0]));
    end
    if (held.size() != NUM_VIC) begin
      mhn_log::error($sformatf("last free entry: %0d valid victim entries, expected %0d",
                               held.size(), NUM_VIC));
    end

    // Full victim directory: both misses back-invalidate, never one target twice
    race(sets[2], sets[1], 62, "same target");
    if (env.model.binv_starts[0] != 3) begin
      mhn_log::error($sformatf("same target: %0d back-invalidations, expected 3",
                               env.model.binv_starts[0]));
    end
    if (env.model.binv_history[0][1] == env.model.binv_history[0][2]) begin
      mhn_log::error($sformatf("same target: line %s back-invalidated twice",
                               mhn_addr::str(env.model.binv_history[0][1])));
    end

    // The same again with the victim directory off, so that both back-invalidate in place
    set_victim_enable(0, 1'b0);
    race(sets[1], sets[2], 58, "in place");
    set_victim_enable(0, 1'b1);
    check_binv_counters(0, overflow, other);
    if (overflow != 3 || other != 2) begin
      mhn_log::error($sformatf("CNT_BINV_OVF %0d and CNT_BINV_OTHER %0d, expected 3 and 2",
                               overflow, other));
    end
    env.finish($sformatf(
               "back-to-back misses in sets %0d and %0d: %0d back-invalidations, CNT_BINV_OVF %0d, CNT_BINV_OTHER %0d",
               sets[1], sets[2], env.model.binv_starts[0], overflow, other));
  endtask
endclass

// ----------------------------------------------------------------------------
// B2: single-bit errors under full-rate traffic
// ----------------------------------------------------------------------------

class test_ecc_rate extends mhn_ecc_test;
  localparam int PoolSets = 64;
  localparam int PoolLines = 12;
  localparam int Injections = 400;
  localparam int Gap = 12;

  function new(mhn_env env);
    super.new(env);
    no_backpressure();
    env.cfg.mesh_latency_min  = 2;
    env.cfg.mesh_latency_max  = 6;
    env.cfg.mem_latency_min   = 20;
    env.cfg.mem_latency_max   = 60;
    env.cfg.max_outstanding   = 8;
    env.cfg.cache_lines       = 8;
    env.cfg.issue_pct         = 60;
    env.cfg.silent_drop_pct   = 0;
  endfunction

  // Flips one bit of a random way of a pool set whose word is a codeword, so
  // that no entry ever holds two errors
  task inject(output bit landed);
    dir_row_t     row;
    coded_entry_t word;
    logic [ENTRY_W-1:0] bits;
    int           slice;
    int           set;
    int           way;
    landed = 1'b0;
    slice  = $urandom_range(TB_SLICES - 1, 0);
    set    = env.pool_sets[$urandom_range(env.pool_sets.size() - 1, 0)];
    way    = $urandom_range(NUM_WAYS - 1, 0);
    @(negedge env.vifs[0].clk);
    backdoor_key.get();
    dir_access.read_row(slice, set, row);
    word = row.ways[way];
    if (decode_status(word) == 0 && word == encode(word.entry)) begin
      bits = ENTRY_W'(word);
      bits[random_bit()] ^= 1'b1;
      row.ways[way] = coded_entry_t'(bits);
      dir_access.write_row(slice, set, row);
      landed = 1'b1;
    end
    backdoor_key.put();
  endtask

  // After the traffic, a ReadOnce in every pool set of each slice reads
  // every row, and each must then hold codewords only
  task sweep(output int dirty_rows);
    dirty_rows = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      foreach (env.pool_sets[index]) begin
        dir_row_t  row;
        mhn_io_req handle;
        bit        clean;
        row_read(slice, env.pool_sets[index], row);
        clean = 1'b1;
        for (int way = 0; way < NUM_WAYS; way++) begin
          if (decode_status(row.ways[way]) != 0) clean = 1'b0;
        end
        if (clean) continue;
        dirty_rows++;
        io_request(0, REQ_READ_ONCE, fresh_line(slice, env.pool_sets[index]), handle);
        env.wait_cycles(8);
        row_read(slice, env.pool_sets[index], row);
        for (int way = 0; way < NUM_WAYS; way++) begin
          if (decode_status(row.ways[way]) != 0 || row.ways[way] != encode(row.ways[way].entry)) begin
            mhn_log::error($sformatf("slice %0d set %0d way %0d holds %h after a ReadOnce of the set",
                                     slice, env.pool_sets[index], way, row.ways[way]));
          end
        end
      end
    end
  endtask

  task run();
    int unsigned accepted_start[TB_SLICES];
    int unsigned start_cycle;
    int          landed_count;
    int          dirty_rows;
    string       figures;
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));
    end
    env.build_pool(PoolSets, PoolLines);
    env.start_random(1 << 30);
    env.wait_cycles(1000);
    for (int slice = 0; slice < TB_SLICES; slice++) accepted_start[slice] = env.req_accepted[slice];
    start_cycle  = mhn_log::cycle;
    landed_count = 0;
    for (int count = 0; count < Injections; count++) begin
      bit landed;
      inject(landed);
      landed_count += landed;
      env.wait_cycles($urandom_range(2 * Gap, 1));
    end
    figures = "";
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      figures = {figures, $sformatf(" slice%0d %0.3f/cycle", slice,
                                    real'(env.req_accepted[slice] - accepted_start[slice]) /
                                    real'(mhn_log::cycle - start_cycle))};
    end
    stop_traffic();
    env.wait_quiet();
    sweep(dirty_rows);

    // A single error is never logged, retired or raised
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      expect_reg(slice, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG after single errors");
      expect_reg(slice, REG_IRQ_STATUS, 32'h18, 0, "ECC_UNCORR and RETIRE_OVF after single errors");
      for (int entry = 0; entry < NUM_RETIRE; entry++) begin
        expect_reg(slice, REG_RETIRE0 + 12'(4 * entry), 32'h8000_0000, 0,
                   "retire entry after single errors");
      end
      if (env.vifs[slice].irq_err !== 1'b0) mhn_log::error("irq_err high after single errors only");
    end
    checkpoint();
    env.finish($sformatf(
               "%0d single errors injected in %0d sets with REQ handshakes per cycle of%s, %0d rows still faulty at the end and swept",
               landed_count, env.pool_sets.size(), figures, dirty_rows));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_bank_test_create(string name, mhn_env env);
  test_bank_b1  b1_test;
  test_ecc_rate ecc_rate_test;
  case (name)
    "bank_b1": begin
      b1_test = new(env);
      return b1_test;
    end
    "ecc_rate": begin
      ecc_rate_test = new(env);
      return ecc_rate_test;
    end
    default: return null;
  endcase
endfunction
