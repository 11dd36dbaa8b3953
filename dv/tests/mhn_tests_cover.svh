// ============================================================================
// mhn_tests_cover.svh  Short tests of rare directory and intake cases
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
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_cover_test_create(string name, mhn_env env);
  test_promote_free_way promote_free_way_test;
  case (name)
    "promote_free_way": begin
      promote_free_way_test = new(env);
      return promote_free_way_test;
    end
    default: return null;
  endcase
endfunction
