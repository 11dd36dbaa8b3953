// ============================================================================
// mhn_tests_directed.svh  Directed flows of the core requests
// ============================================================================

// ----------------------------------------------------------------------------
// ReadShared on EX(9) is forwarded by 9
// ----------------------------------------------------------------------------

class test_ex_fwd extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines  [2];
    mhn_core_req handle;
    boot();
    lines[0] = mhn_addr::line_of(mhn_addr::nearest_in_slice(48'h0_4a21_07c0, 0));
    lines[1] = fresh_line(1);
    env.add_pool_line(lines[0]);

    // Clean owner, then a dirty owner in the other slice
    foreach (lines[index]) begin
      make_owned(9, lines[index], index == 1);
      expect_state(lines[index], "EX(9)");
      request(17, REQ_READ_SHARED, lines[index], handle);
      expect_grant(handle, ST_SC, 9);
      expect_state(lines[index], "SH2(9,17)");
      if (env.cores[9].state_of(lines[index]) != CS_S) begin
        mhn_log::error("core 9 did not keep SC after forwarding");
      end
    end
    checkpoint();
    env.finish($sformatf("line %s forwarded by 9, directory SH2(9,17)", mhn_addr::str(lines[0])));
  endtask
endclass

// ----------------------------------------------------------------------------
// ReadUnique on SH2(3,9) invalidates both and reads memory
// ----------------------------------------------------------------------------

class test_ru_sh2 extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req handle;
    int unsigned reads_before;
    int          sharers      [$];
    boot();
    line = mhn_addr::line_of(mhn_addr::nearest_in_slice(48'h0_4a21_07c0, 0));
    env.add_pool_line(line);
    sharers = '{3, 9};
    make_shared(line, sharers);
    expect_state(line, "SH2(3,9)");
    reads_before = env.mems[0].reads_accepted;
    request(17, REQ_READ_UNIQUE, line, handle);
    expect_grant(handle, ST_UC, HOME_NODE_BASE);
    expect_state(line, "EX(17)");
    if (env.mems[0].reads_accepted != reads_before + 1) begin
      mhn_log::error(
          $sformatf(
          "ReadUnique made %0d memory reads, expected 1", env.mems[0].reads_accepted - reads_before
          ));
    end
    if (env.cores[3].state_of(line) != CS_I || env.cores[9].state_of(line) != CS_I) begin
      mhn_log::error("a sharer kept its copy after ReadUnique");
    end
    checkpoint();
    env.finish("ReadUnique on SH2(3,9): both invalidated, EX(17) in UC");
  endtask
endclass

// ----------------------------------------------------------------------------
// Every core request on every prior directory state
// ----------------------------------------------------------------------------

class test_req_types extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  typedef enum int {
    PRIOR_INV,
    PRIOR_EX_OTHER,
    PRIOR_EX_SELF,
    PRIOR_SH1,
    PRIOR_SH2,
    PRIOR_SH3,
    PRIOR_COARSE,
    PRIOR_SH_LISTED,
    PRIOR_COARSE_LISTED
  } prior_e;

  // Builds a prior state on a fresh line; self is the requester
  task build(prior_e prior, int self, int base, line_addr_t line, bit self_dirty);
    int sharers[$];
    case (prior)
      PRIOR_INV: ;
      PRIOR_EX_OTHER: make_owned(base, line, 1'b1);
      PRIOR_EX_SELF: make_owned(self, line, self_dirty);
      PRIOR_SH1: begin
        sharers = '{base};
        make_shared(line, sharers);
      end
      PRIOR_SH2: begin
        sharers = '{base, base + 1};
        make_shared(line, sharers);
      end
      PRIOR_SH3: begin
        sharers = '{base, base + 1, base + 5};
        make_shared(line, sharers);
      end
      PRIOR_COARSE: begin
        sharers = '{base, base + 4, base + 8, base + 13};
        make_shared(line, sharers);
      end
      PRIOR_SH_LISTED: begin
        sharers = '{base, self};
        make_shared(line, sharers);
      end
      PRIOR_COARSE_LISTED: begin
        sharers = '{base, base + 4, base + 8, self};
        make_shared(line, sharers);
      end
      default: ;
    endcase
  endtask

  task run();
    mhn_core_req handle;
    int          cases;
    int          base;
    boot();
    cases = 0;
    for (int opcode_index = 0; opcode_index < 6; opcode_index++) begin
      req_op_e opcode;
      opcode = req_op_e'(int'(REQ_READ_SHARED) + opcode_index);
      for (int prior_index = 0; prior_index <= int'(PRIOR_COARSE_LISTED); prior_index++) begin
        prior_e     prior;
        line_addr_t line;
        int         self;
        bit         legal;
        prior = prior_e'(prior_index);

        // The requester must hold what its request implies
        case (opcode)
          REQ_READ_SHARED, REQ_READ_UNIQUE:
          legal = !(prior inside {PRIOR_EX_SELF, PRIOR_SH_LISTED, PRIOR_COARSE_LISTED});
          REQ_CLEAN_UNIQUE: legal = prior inside {PRIOR_SH_LISTED, PRIOR_COARSE_LISTED};
          REQ_MAKE_UNIQUE: legal = prior != PRIOR_EX_SELF;
          REQ_EVICT: legal = 1'b1;
          REQ_WRITE_BACK_FULL: legal = prior inside {PRIOR_EX_SELF, PRIOR_INV, PRIOR_SH2};
          default: legal = 1'b0;
        endcase
        if (!legal) continue;

        line = fresh_line(cases % 2);
        base = 20 + (cases % 6) * 6;
        self = 2 + cases % 16;
        build(prior, self, base, line, opcode == REQ_WRITE_BACK_FULL);
        request(self, opcode, line, handle);
        if (handle.err != ERR_OK) begin
          mhn_log::error(
              $sformatf("%s on %s failed with %s", opcode.name(), prior.name(), handle.err.name()));
        end
        cases++;
      end
    end
    checkpoint();
    foreach (env.model.flow_seen[combination]) begin
      mhn_log::info($sformatf("flow %s x%0d", combination, env.model.flow_seen[combination]));
    end
    env.finish($sformatf("%0d request and prior-state cases", cases));
  endtask
endclass

// ----------------------------------------------------------------------------
// A writeback crossing a snoop of the same line
// ----------------------------------------------------------------------------

class test_wb_snoop_race extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e racers  [3];
    string   outcome;
    boot();
    racers  = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE};
    outcome = "";
    foreach (racers[index]) begin
      line_addr_t  line;
      mhn_core_req writeback;
      mhn_core_req other;
      int unsigned writes_before;
      int          slice;
      slice = index % 2;
      line  = fresh_line(slice);
      make_owned(9, line, 1'b1);
      writes_before = env.mems[slice].writes_to.exists(line) ? env.mems[slice].writes_to[line] : 0;

      // The writeback is held in the mesh so that the other request is first
      env.xbar.add_rule(1'b0, 9, -1, -1, 60, 1);
      writeback = env.cores[9].queue_request(REQ_WRITE_BACK_FULL, line);
      env.wait_cycles(4);
      other = env.cores[17].queue_request(racers[index], line);
      env.wait_done(other);
      env.wait_done(writeback);
      env.wait_quiet();
      if (writeback.wb_resp == ST_UD) begin
        mhn_log::error($sformatf("%s did not cross the writeback", racers[index].name()));
      end
      begin
        int unsigned writes;
        writes = (env.mems[slice].writes_to.exists(line) ? env.mems[slice].writes_to[line] : 0) -
            writes_before;
        // Only the dirty snoop data of the forwarded read reaches memory
        if (writes != (racers[index] == REQ_READ_SHARED ? 1 : 0)) begin
          mhn_log::error($sformatf(
                         "%s crossing a writeback: %0d memory writes", racers[index].name(), writes
                         ));
        end
      end
      expect_state(line, racers[index] == REQ_READ_SHARED ? "SH1(17)" : "EX(17)");
      outcome = {outcome, $sformatf(" %s:%s", racers[index].name(), writeback.wb_resp.name())};
    end
    checkpoint();
    env.finish($sformatf("writeback data state after the race%s", outcome));
  endtask
endclass

// ----------------------------------------------------------------------------
// An owner answers that it no longer holds the line
// ----------------------------------------------------------------------------

class test_owner_lost extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e readers[2];
    boot();
    readers = '{REQ_READ_SHARED, REQ_READ_UNIQUE};
    foreach (readers[index]) begin
      line_addr_t  line;
      mhn_core_req evict;
      mhn_core_req read;
      line = fresh_line(index % 2);
      make_owned(9, line, 1'b0);

      // The Evict is held in the mesh, so the snoop finds the line gone
      env.xbar.add_rule(1'b0, 9, -1, -1, 80, 1);
      evict = env.cores[9].queue_request(REQ_EVICT, line);
      env.wait_cycles(4);
      read = env.cores[17].queue_request(readers[index], line);
      env.wait_done(read);
      env.wait_done(evict);
      env.wait_quiet();
      expect_grant(read, readers[index] == REQ_READ_SHARED ? ST_SC : ST_UC,
                   HOME_NODE_BASE + index % 2);
      expect_state(line, readers[index] == REQ_READ_SHARED ? "SH1(17)" : "EX(17)");
    end
    if (env.model.owner_lost != 2) begin
      mhn_log::error($sformatf(
                     "owner-lost data from memory seen %0d times, expected 2", env.model.owner_lost
                     ));
    end
    checkpoint();
    env.finish($sformatf("owner-lost reads %0d", env.model.owner_lost));
  endtask
endclass

// ----------------------------------------------------------------------------
// CleanUnique after the copy was lost, with pointer and COARSE entries
// ----------------------------------------------------------------------------

class test_cu_lost extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req upgrade;
    mhn_core_req handle;
    int          sharers [$];
    boot();

    // Pointer entry: 4 takes the line while 17's upgrade is in the mesh
    line    = fresh_line(0);
    sharers = '{17, 3};
    make_shared(line, sharers);
    env.xbar.add_rule(1'b0, 17, -1, -1, 100, 1);
    upgrade = env.cores[17].queue_request(REQ_CLEAN_UNIQUE, line);
    env.wait_cycles(4);
    request(4, REQ_READ_UNIQUE, line, handle);
    env.wait_done(upgrade);
    if (!upgrade.got_data) mhn_log::error("CleanUnique after a lost SC copy got no data");
    expect_grant(upgrade, ST_UC, 4);
    expect_state(line, "EX(17)");

    // COARSE entry with 17's group marked by core 16
    line    = fresh_line(1);
    sharers = '{17, 21};
    make_shared(line, sharers);
    env.xbar.add_rule(1'b0, 17, -1, -1, 1500, 1);
    upgrade = env.cores[17].queue_request(REQ_CLEAN_UNIQUE, line);
    env.wait_cycles(4);
    request(20, REQ_READ_UNIQUE, line, handle);
    request(16, REQ_READ_SHARED, line, handle);
    request(30, REQ_READ_SHARED, line, handle);
    request(40, REQ_READ_SHARED, line, handle);
    expect_state(line, "COARSE(04b0)");
    env.wait_done(upgrade, 4000);
    if (!upgrade.got_data) begin
      mhn_log::error("CleanUnique on COARSE with its group marked got no data");
    end
    expect_grant(upgrade, ST_UC, HOME_NODE_BASE + 1);
    expect_state(line, "EX(17)");
    checkpoint();
    env.finish("CleanUnique after loss: pointer and COARSE entries both returned data");
  endtask
endclass
