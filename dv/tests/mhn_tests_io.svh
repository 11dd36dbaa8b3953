// ============================================================================
// mhn_tests_io.svh  I/O requests, atomics, races and set overflow
// ============================================================================

// ----------------------------------------------------------------------------
// Every I/O request on every prior directory state
// ----------------------------------------------------------------------------

class test_io_flows extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  typedef enum int {
    PRIOR_INV,
    PRIOR_EX_CLEAN,
    PRIOR_EX_DIRTY,
    PRIOR_SH1,
    PRIOR_SH2,
    PRIOR_SH3,
    PRIOR_COARSE
  } prior_e;

  task build(prior_e prior, int base, line_addr_t line, ref int holders[$]);
    holders.delete();
    case (prior)
      PRIOR_INV: ;
      PRIOR_EX_CLEAN: holders = '{base};
      PRIOR_EX_DIRTY: holders = '{base};
      PRIOR_SH1: holders = '{base};
      PRIOR_SH2: holders = '{base, base + 1};
      PRIOR_SH3: holders = '{base, base + 1, base + 5};
      PRIOR_COARSE: holders = '{base, base + 4, base + 8, base + 13};
      default: ;
    endcase
    if (prior inside {PRIOR_EX_CLEAN, PRIOR_EX_DIRTY})
      make_owned(base, line, prior == PRIOR_EX_DIRTY);
    else if (prior != PRIOR_INV) make_shared(line, holders);
  endtask

  // The line as memory holds it must be the last write when no core holds it
  function void expect_memory(line_addr_t line, string what);
    if (env.mems[mhn_addr::slice_of_line(line)].peek(line) != env.sb.latest(line)) begin
      mhn_log::error($sformatf("%s: memory of %s is not the last write", what, mhn_addr::str(line)
                     ));
    end
  endfunction

  task run();
    req_op_e     opcodes  [3];
    mhn_io_req   handle;
    mhn_core_req readback;
    int          cases;
    boot();
    opcodes = '{REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL};
    cases   = 0;
    foreach (opcodes[opcode_index]) begin
      for (int prior_index = 0; prior_index <= int'(PRIOR_COARSE); prior_index++) begin
        prior_e       prior;
        line_addr_t   line;
        int           base;
        int           holders      [$];
        string        entry_before;
        cache_state_e held         [$];
        string        what;
        prior = prior_e'(prior_index);
        line  = fresh_line(cases % 2);
        base  = 20 + (cases % 6) * 6;
        build(prior, base, line, holders);
        entry_before = env.model.state_of(line).str();
        foreach (holders[index]) held.push_back(env.cores[holders[index]].state_of(line));
        what = $sformatf("%s on %s", opcodes[opcode_index].name(), prior.name());

        io_request(cases % NUM_IO, opcodes[opcode_index], line, handle);
        if (handle.err != ERR_OK) begin
          mhn_log::error($sformatf("%s ended with %s", what, handle.err.name()));
        end

        if (opcodes[opcode_index] == REQ_READ_ONCE) begin
          // A snapshot leaves the entry and every copy as they were
          expect_state(line, entry_before);
          foreach (holders[index]) begin
            if (env.cores[holders[index]].state_of(line) != held[index]) begin
              mhn_log::error($sformatf(
                             "%s: core %0d went from %s to %s",
                             what,
                             holders[index],
                             held[index].name(),
                             env.cores[holders[index]].state_of(
                                 line
                             ).name()
                             ));
            end
          end
        end else begin
          expect_state(line, "INV");
          foreach (holders[index]) begin
            if (env.cores[holders[index]].state_of(line) != CS_I) begin
              mhn_log::error($sformatf("%s: core %0d kept a copy", what, holders[index]));
            end
          end
          expect_memory(line, what);

          // Read back through a core
          request(62, REQ_READ_SHARED, line, readback);
          expect_grant(readback, ST_UC, HOME_NODE_BASE + cases % 2);
          request(62, REQ_EVICT, line, readback);
        end
        cases++;
      end
    end

    // Write errors reach the requester in the Comp and are not logged
    for (int slice = 0; slice < TB_SLICES; slice++) write_reg(slice, REG_IRQ_ENABLE, 32'h3f);
    for (int index = 0; index < 2; index++) begin
      line_addr_t line;
      req_op_e    opcode;
      bit   [1:0] bresp;
      resp_err_e  expected;
      opcode   = index == 0 ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL;
      bresp    = index == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      expected = index == 0 ? ERR_DERR : ERR_NDERR;
      line     = fresh_line(index);
      make_owned(10 + index, line, 1'b1);
      env.mems[index].write_error[line] = bresp;
      io_request(index, opcode, line, handle);
      if (handle.err != expected) begin
        mhn_log::error($sformatf(
                       "%s with BRESP %0d: Comp err %s, expected %s",
                       opcode.name(),
                       bresp,
                       handle.err.name(),
                       expected.name()
                       ));
      end
      expect_state(line, "INV");
      env.wait_quiet();
      expect_reg(index, REG_IRQ_STATUS, 32'(1 << IRQ_MEM_WERR), 32'h0,
                 "MEM_WERR after an I/O write error");
      expect_reg(index, REG_WERR_ADDR_HI, 32'h8000_0000, 32'h0,
                 "WERR valid after an I/O write error");
      cases++;
    end

    checkpoint();
    foreach (env.model.flow_seen[combination]) begin
      mhn_log::info($sformatf("flow %s x%0d", combination, env.model.flow_seen[combination]));
    end
    env.finish($sformatf("%0d I/O request and prior-state cases, two with write errors", cases));
  endtask
endclass

// ----------------------------------------------------------------------------
// WriteUniqueFull waits for a late snoop response before its Comp
// ----------------------------------------------------------------------------

class test_io_write_snoop_wait extends mhn_test;
  localparam int Hold = 200;
  localparam int Followers = 6;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    line_addr_t  others        [Followers];
    mhn_core_req followers     [Followers];
    mhn_io_req   write;
    int          sharers       [        $];
    int unsigned snoops_before;
    int unsigned held_cycle;
    boot();
    line = mhn_addr::line_of(mhn_addr::nearest_in_slice(48'h0_4a21_07c0, 0));
    env.add_pool_line(line);
    sharers = '{3, 9};
    make_shared(line, sharers);
    expect_state(line, "SH2(3,9)");

    // Lines that core 9 shares, so that a reused tracker would count its late response
    foreach (others[index]) begin
      others[index] = fresh_line(0);
      sharers       = '{9, 40 + index};
      make_shared(others[index], sharers);
    end

    // Only the SnpResp of core 9 to the write's snoop is held
    env.xbar.add_rule(1'b0, 9, HOME_NODE_BASE, int'(RSP_SNP_RESP), Hold, 1);
    snoops_before = env.cores[9].snoops;
    write = env.ios[0].queue_request(REQ_WRITE_UNIQUE_FULL, line);
    while (env.cores[9].snoops == snoops_before) env.wait_cycles(1);
    held_cycle = mhn_log::cycle;
    foreach (others[index]) begin
      followers[index] = env.cores[30+index].queue_request(REQ_READ_UNIQUE, others[index]);
    end

    env.wait_io_done(write);
    foreach (followers[index]) env.wait_done(followers[index]);
    if (write.err != ERR_OK)
      mhn_log::error($sformatf("WriteUniqueFull ended with %s", write.err.name()));
    if (write.done_cycle < held_cycle + Hold) begin
      mhn_log::error($sformatf(
                     "Comp of the write reached node 64 %0d cycles after core 9 answered, hold %0d",
                     write.done_cycle - held_cycle,
                     Hold
                     ));
    end
    foreach (followers[index]) begin
      expect_grant(followers[index], ST_UC, HOME_NODE_BASE);
      expect_state(others[index], $sformatf("EX(%0d)", 30 + index));
    end
    expect_state(line, "INV");
    if (env.cores[3].state_of(line) != CS_I || env.cores[9].state_of(line) != CS_I) begin
      mhn_log::error("a sharer kept its copy after WriteUniqueFull");
    end
    checkpoint();
    expect_reg(0, REG_UNEXP_COUNT, '1, 32'h0, "UNEXP_COUNT after the late response");
    env.finish($sformatf(
               "WriteUniqueFull on SH2(3,9), SnpResp of 9 held %0d cycles, Comp %0d cycles after the hold began",
               Hold,
               write.done_cycle - held_cycle
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// ReadOnce served from a pending writeback, which then writes memory
// ----------------------------------------------------------------------------

class test_readonce_wb_race extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req writeback;
    mhn_core_req readback;
    mhn_io_req   snapshot;
    line_data_t  dirty;
    int unsigned writes_before;
    int unsigned snoops_before;
    int unsigned writes;
    boot();
    line = fresh_line(0);
    make_owned(9, line, 1'b1);
    dirty         = env.cores[9].lines[line].data;
    writes_before = env.mems[0].writes_to.exists(line) ? env.mems[0].writes_to[line] : 0;
    snoops_before = env.cores[9].snoops;

    // The WriteBackFull is held in the mesh so that the ReadOnce is first
    env.xbar.add_rule(1'b0, 9, -1, -1, 60, 1);
    writeback = env.cores[9].queue_request(REQ_WRITE_BACK_FULL, line);
    env.wait_cycles(4);
    snapshot = env.ios[0].queue_request(REQ_READ_ONCE, line);
    env.wait_io_done(snapshot);
    env.wait_done(writeback);
    env.wait_quiet();

    if (env.cores[9].snoops != snoops_before + 1) begin
      mhn_log::error(
          $sformatf(
          "core 9 got %0d snoops, expected one SnpOnce", env.cores[9].snoops - snoops_before));
    end
    if (snapshot.err != ERR_OK || snapshot.data != dirty) begin
      mhn_log::error($sformatf(
                     "ReadOnce err %s, data %s 9's dirty line",
                     snapshot.err.name(),
                     snapshot.data == dirty ? "equals" : "differs from"
                     ));
    end
    if (writeback.wb_resp != ST_UD) begin
      mhn_log::error($sformatf(
                     "pending writeback left in %s after SnpOnce", writeback.wb_resp.name()));
    end
    writes = (env.mems[0].writes_to.exists(line) ? env.mems[0].writes_to[line] : 0) - writes_before;
    if (writes != 1)
      mhn_log::error($sformatf("%0d memory writes, expected the writeback only", writes));
    if (env.mems[0].peek(line) != dirty) mhn_log::error("memory does not hold 9's data");
    expect_state(line, "INV");

    // A later read returns 9's data from memory
    request(17, REQ_READ_SHARED, line, readback);
    expect_grant(readback, ST_UC, HOME_NODE_BASE);
    if (readback.data != dirty)
      mhn_log::error("ReadShared after the writeback did not return 9's data");
    checkpoint();
    env.finish("ReadOnce answered by SnpRespData UD from a pending writeback, then the writeback");
  endtask
endclass

// ----------------------------------------------------------------------------
// More lines of one set cached than the set has ways
// ----------------------------------------------------------------------------

class test_set_overflow extends mhn_test;
  localparam int Lines = 20;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines  [Lines];
    mhn_core_req handle;
    int          set;
    boot();
    set = $urandom_range(NUM_SETS - 1, 0);

    // Each line is owned dirty by its own core
    foreach (lines[index]) begin
      lines[index] = fresh_line(0, set);
      make_owned(1 + index, lines[index], 1'b1);
    end
    checkpoint();

    // A lost entry shows as stale memory data here
    foreach (lines[index]) begin
      request(32 + index, REQ_READ_SHARED, lines[index], handle);
      if (handle.err != ERR_OK) begin
        mhn_log::error($sformatf("ReadShared of line %0d ended with %s", index, handle.err.name()));
      end
    end
    checkpoint();
    env.finish($sformatf("%0d dirty lines in set %0d of slice 0, %0d ways", Lines, set, NUM_WAYS));
  endtask
endclass

// ----------------------------------------------------------------------------
// Evict crossing a snoop of the same line, in both orders
// ----------------------------------------------------------------------------

class test_evict_snoop_race extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  typedef enum int {
    RACE_READ_ONCE,
    RACE_WRITE_PTL,
    RACE_MAKE_UNIQUE,
    RACE_EVICT_FIRST
  } race_e;

  task run();
    string outcome;
    boot();
    outcome = "";
    for (int race_index = 0; race_index <= int'(RACE_EVICT_FIRST); race_index++) begin
      race_e       race;
      line_addr_t  line;
      mhn_core_req evict;
      mhn_core_req upgrade;
      mhn_io_req   io_handle;
      int unsigned snoops_before;
      int          sharers       [$];
      string       expected;
      race = race_e'(race_index);
      line = fresh_line(race_index % 2);
      if (race == RACE_MAKE_UNIQUE) begin
        sharers = '{9, 5};
        make_shared(line, sharers);
      end else begin
        make_owned(9, line, 1'b0);
      end
      snoops_before = env.cores[9].snoops;

      if (race == RACE_EVICT_FIRST) begin
        request(9, REQ_EVICT, line, evict);
        io_handle = env.ios[race_index].queue_request(REQ_READ_ONCE, line);
        env.wait_io_done(io_handle);
        expected = "INV";
      end else begin
        // The Evict is held in the mesh, so the snoop finds the line gone
        env.xbar.add_rule(1'b0, 9, -1, -1, 80, 1);
        evict = env.cores[9].queue_request(REQ_EVICT, line);
        env.wait_cycles(4);
        case (race)
          RACE_READ_ONCE: begin
            io_handle = env.ios[race_index].queue_request(REQ_READ_ONCE, line);
            env.wait_io_done(io_handle);
            expected = "INV";
          end
          RACE_WRITE_PTL: begin
            io_handle = env.ios[race_index].queue_request(REQ_WRITE_UNIQUE_PTL, line);
            env.wait_io_done(io_handle);
            expected = "INV";
          end
          default: begin
            upgrade = env.cores[17].queue_request(REQ_MAKE_UNIQUE, line);
            env.wait_done(upgrade);
            expected = "EX(17)";
          end
        endcase
        env.wait_done(evict);
      end
      env.wait_quiet();
      if (race != RACE_MAKE_UNIQUE && io_handle.err != ERR_OK) begin
        mhn_log::error($sformatf("%s: I/O request ended with %s", race.name(), io_handle.err.name()
                       ));
      end
      if (env.cores[9].snoops != snoops_before + (race == RACE_EVICT_FIRST ? 0 : 1)) begin
        mhn_log::error($sformatf(
                       "%s: core 9 got %0d snoops", race.name(), env.cores[9].snoops - snoops_before
                       ));
      end
      expect_state(line, expected);
      outcome = {outcome, $sformatf(" %s:%s", race.name(), env.model.state_of(line).str())};
    end
    checkpoint();
    env.finish($sformatf("Evict against a snoop, entries after:%s", outcome));
  endtask
endclass
