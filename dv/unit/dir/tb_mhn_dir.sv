// ============================================================================
// tb_mhn_dir.sv : Unit test of the directory pipeline
// ============================================================================

module tb_mhn_dir;

  import mhn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int ClockHalf = 5;
  localparam int WatchdogCycles = 2000;
  localparam int FastLatency = 4;
  localparam int SlowLatency = 5;
  localparam int CodedW = ENTRY_W;
  localparam int HammingW = ECC_W - 1;

  // Tracker states of the testbench
  localparam int TrkIdle = 0;
  localparam int TrkWaiting = 1;
  localparam int TrkInflight = 2;
  localparam int TrkLocked = 3;
  localparam int TrkParked = 4;

  // Injected fault kinds
  localparam int FaultSingle = 1;
  localparam int FaultDouble = 2;
  localparam int FaultReserved = 3;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  logic         trk_dir_req_valid;
  trk_dir_req_t trk_dir_req;
  logic         dir_trk_req_ready;
  logic         trk_dir_kill;
  logic         dir_trk_rsp_valid;
  dir_trk_rsp_t dir_trk_rsp;
  trk_lock_t    trk_dir_lock          [NUM_TRK];
  logic         csr_dir_victim_enable;
  logic         dir_csr_scrub_done;
  logic         dir_csr_ecc_valid;
  dir_ecc_log_t dir_csr_ecc;

  mhn_dir u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp          (dir_trk_rsp),
      .trk_dir_lock         (trk_dir_lock),
      .csr_dir_victim_enable(csr_dir_victim_enable),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (dir_csr_ecc_valid),
      .dir_csr_ecc          (dir_csr_ecc)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  // ==========================================================================
  // Model of the directory
  // ==========================================================================

  // Holders in a form independent of the pointer layout
  typedef struct {
    fmt_e      fmt;
    bit [63:0] cores;
    bit [15:0] groups;
  } holders_t;

  typedef struct {
    bit       valid;
    tag_t     tag;
    holders_t holders;
  } model_way_t;

  typedef struct {
    model_way_t      ways[NUM_WAYS];
    bit [PLRU_W-1:0] plru;
  } model_set_t;

  model_set_t              model          [NUM_SETS];

  // Faults written through the backdoor and not yet seen by a lookup
  int                      fault_kind     [NUM_SETS] [NUM_WAYS];
  bit         [CodedW-1:0] fault_raw      [NUM_SETS] [NUM_WAYS];
  bit                      set_touched    [NUM_SETS];

  // Retire table
  int                      retired_set    [       $];
  int                      retired_way    [       $];

  // Expected uncorrectable reports
  int                      expect_ecc_set [       $];
  int                      expect_ecc_way [       $];

  int                      error_count;
  int                      check_count;
  int                      cycle_count;
  int                      last_progress;
  int                      response_count;
  int                      park_count;
  int                      hit_count;
  int                      slow_count;
  int                      kill_count;
  int                      ecc_count;
  int                      free_count;

  function automatic holders_t holders_none();
    holders_t holders;
    holders.fmt    = FMT_INV;
    holders.cores  = '0;
    holders.groups = '0;
    return holders;
  endfunction

  function automatic int count_bits(bit [63:0] value);
    int count;
    count = 0;
    for (int index = 0; index < 64; index++) count += int'(value[index]);
    return count;
  endfunction

  function automatic bit holders_equal(holders_t left, holders_t right);
    return (left.fmt == right.fmt) && (left.cores == right.cores) && (left.groups == right.groups);
  endfunction

  function automatic string holders_text(holders_t holders);
    return
        $sformatf("%s cores=%016h groups=%04h", holders.fmt.name(), holders.cores, holders.groups);
  endfunction

  // Pointer slots are six bits from the bottom of the sharer field
  function automatic holders_t holders_from_state(state_t state, output bit well_formed);
    holders_t holders;
    int       pointers;
    holders     = holders_none();
    holders.fmt = state.fmt;
    well_formed = 1'b1;
    pointers    = 0;
    case (state.fmt)
      FMT_INV: well_formed = (state.sharers == '0);
      FMT_EX, FMT_SH1: pointers = 1;
      FMT_SH2: pointers = 2;
      FMT_SH3: pointers = 3;
      FMT_COARSE: begin
        holders.groups = state.sharers[15:0];
        well_formed    = (state.sharers[SHR_W-1:16] == '0) && (state.sharers[15:0] != '0);
      end
      default: well_formed = 1'b0;
    endcase
    for (int slot = 0; slot < pointers; slot++) begin
      holders.cores[state.sharers[slot*6+:6]] = 1'b1;
    end
    if (pointers > 0) begin
      if (count_bits(holders.cores) != pointers) well_formed = 1'b0;
      if ((state.sharers >> (pointers * 6)) != '0) well_formed = 1'b0;
    end
    return holders;
  endfunction

  function automatic holders_t holders_ex(int core);
    holders_t holders;
    holders = holders_none();
    holders.fmt = FMT_EX;
    holders.cores[core] = 1'b1;
    return holders;
  endfunction

  function automatic fmt_e shared_fmt(int count);
    case (count)
      1: return FMT_SH1;
      2: return FMT_SH2;
      3: return FMT_SH3;
      default: return FMT_INV;
    endcase
  endfunction

  // Requester added to a shared or coarse line
  function automatic holders_t holders_add(holders_t prior, int core);
    holders_t next;
    next = prior;
    if (prior.fmt == FMT_COARSE) begin
      next.groups[core/4] = 1'b1;
    end else if (prior.cores[core]) begin
      next = prior;
    end else if (count_bits(prior.cores) < 3) begin
      next.cores[core] = 1'b1;
      next.fmt = shared_fmt(count_bits(next.cores));
    end else begin
      next.fmt = FMT_COARSE;
      for (int other = 0; other < 64; other++) begin
        if (prior.cores[other]) next.groups[other/4] = 1'b1;
      end
      next.groups[core/4] = 1'b1;
      next.cores = '0;
    end
    return next;
  endfunction

  // Requester removed from the pointers; a coarse line keeps every group
  function automatic holders_t holders_remove(holders_t prior, int core);
    holders_t next;
    next = prior;
    if (prior.fmt == FMT_COARSE || prior.fmt == FMT_INV || !prior.cores[core]) return next;
    next.cores[core] = 1'b0;
    if (next.cores == '0) return holders_none();
    next.fmt = shared_fmt(count_bits(next.cores));
    return next;
  endfunction

  // The flows of the architecture: the entry after each request
  function automatic holders_t model_flow(req_op_e opcode, holders_t prior, int requester);
    int core;
    core = requester % 64;
    case (opcode)
      REQ_READ_SHARED: begin
        if (prior.fmt == FMT_INV) return holders_ex(core);
        if (prior.fmt == FMT_EX) begin
          if (prior.cores[core]) return prior;
          begin
            holders_t next;
            next = prior;
            next.cores[core] = 1'b1;
            next.fmt = FMT_SH2;
            return next;
          end
        end
        return holders_add(prior, core);
      end
      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: return holders_ex(core);
      REQ_EVICT, REQ_WRITE_BACK_FULL: return holders_remove(prior, core);
      REQ_READ_ONCE: return prior;
      default: return holders_none();
    endcase
  endfunction

  // ==========================================================================
  // SECDED code of the entries: data bit i sits at the i-th codeword
  // position that is not a power of two, and the top check bit is the
  // parity of the whole codeword
  // ==========================================================================

  int code_position[ENTRY_DATA_W];

  function automatic void build_code();
    int position;
    position = 1;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      code_position[index] = position;
    end
  endfunction

  function automatic bit [ECC_W-1:0] model_check(bit [ENTRY_DATA_W-1:0] data);
    bit [HammingW-1:0] hamming;
    bit                parity;
    hamming = '0;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      if (data[index]) hamming ^= code_position[index][HammingW-1:0];
    end
    parity = (^data) ^ (^hamming);
    return {parity, hamming};
  endfunction

  function automatic bit [ENTRY_DATA_W-1:0] model_entry_data(model_way_t way);
    entry_t entry;
    entry = '0;
    entry.tag = way.tag;
    if (!way.valid) return entry;
    entry.fmt = way.holders.fmt;
    case (way.holders.fmt)
      FMT_COARSE: entry.sharers = SHR_W'(way.holders.groups);
      default: begin
        int slot;
        slot = 0;
        for (int core = 0; core < 64; core++) begin
          if (way.holders.cores[core]) begin
            entry.sharers[slot*6+:6] = 6'(core);
            slot++;
          end
        end
      end
    endcase
    return entry;
  endfunction

  // ==========================================================================
  // Tree PLRU: node k has children 2k+1 and 2k+2, and a touch of the lower
  // half sets the node bit
  // ==========================================================================

  function automatic bit [PLRU_W-1:0] plru_touch(bit [PLRU_W-1:0] state, int way);
    int low;
    int high;
    int node;
    low  = 0;
    high = NUM_WAYS;
    node = 0;
    while (high - low > 1) begin
      int middle;
      middle = (low + high) / 2;
      if (way < middle) begin
        state[node] = 1'b1;
        high        = middle;
        node        = 2 * node + 1;
      end else begin
        state[node] = 1'b0;
        low         = middle;
        node        = 2 * node + 2;
      end
    end
    return state;
  endfunction

  // ==========================================================================
  // Testbench trackers
  // ==========================================================================

  int                      trk_state          [ NUM_TRK];
  line_t                   trk_line           [ NUM_TRK];
  req_op_e                 trk_opcode         [ NUM_TRK];
  node_id_t                trk_src            [ NUM_TRK];
  int                      trk_timer          [ NUM_TRK];
  int                      trk_accept_cycle   [ NUM_TRK];
  bit                      trk_expect_slow    [ NUM_TRK];
  bit                      trk_lock_valid     [ NUM_TRK];
  int                      trk_lock_set       [ NUM_TRK];
  int                      trk_lock_way       [ NUM_TRK];
  bit                      trk_hold_forever   [ NUM_TRK];
  int                      trk_last_result    [ NUM_TRK];
  int                      trk_responses      [ NUM_TRK];

  // Locked ways of the set as driven in the D1 cycle of each lookup
  bit       [NUM_WAYS-1:0] trk_locks_seen     [ NUM_TRK];

  int                      set_inflight       [NUM_SETS];
  int                      set_quiet_after    [NUM_SETS];

  int                      presented_trk;
  int                      present_pointer;
  int                      kill_percent;
  int                      lock_hold_max;
  bit                      random_issue;
  int                      accepted_count;
  int                      first_accept_cycle;
  int                      last_accept_cycle;

  function automatic bit line_busy(line_t line);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] != TrkIdle && trk_line[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit set_quiet(int set);
    return (set_inflight[set] == 0) && (set_quiet_after[set] <= cycle_count) &&
        !(trk_dir_req_valid && line_set(trk_dir_req.line) == set_idx_t'(set));
  endfunction

  function automatic bit [NUM_WAYS-1:0] locked_ways(int set);
    bit [NUM_WAYS-1:0] ways;
    ways = '0;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_dir_lock[index].loc.valid && int'(trk_dir_lock[index].set) == set) begin
        ways[trk_dir_lock[index].loc.index[WAY_W-1:0]] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic bit [NUM_WAYS-1:0] retired_ways(int set);
    bit [NUM_WAYS-1:0] ways;
    ways = '0;
    foreach (retired_set[index]) begin
      if (retired_set[index] == set) ways[retired_way[index]] = 1'b1;
    end
    return ways;
  endfunction

  function automatic void fail(string message);
    error_count++;
    $error("t=%0t cycle %0d: %s", $time, cycle_count, message);
  endfunction

  // ==========================================================================
  // Response check against the model
  // ==========================================================================

  function automatic void check_response(dir_trk_rsp_t rsp);
    int                      trk;
    int                      set;
    tag_t                    tag;
    bit       [NUM_WAYS-1:0] bad;
    bit       [NUM_WAYS-1:0] retired;
    bit       [NUM_WAYS-1:0] locked;
    bit                      slow;
    int                      hit_way;
    holders_t                prior;
    holders_t                next;
    holders_t                seen_prior;
    holders_t                seen_next;
    bit                      well_formed;
    bit                      next_valid;
    bit                      expect_park;
    int                      target;
    int                      latency;

    trk = int'(rsp.trk);
    check_count++;
    response_count++;
    if (trk_state[trk] != TrkInflight) begin
      fail($sformatf("response for tracker %0d, which has no lookup", trk));
      return;
    end
    set  = int'(line_set(trk_line[trk]));
    tag  = line_tag(trk_line[trk]);
    slow = 1'b0;
    bad  = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (fault_kind[set][way] != 0) slow = 1'b1;
      if (fault_kind[set][way] == FaultDouble || fault_kind[set][way] == FaultReserved) begin
        bad[way] = 1'b1;
      end
    end
    if (slow) slow_count++;

    // Latency from acceptance
    latency = cycle_count - trk_accept_cycle[trk];
    if (latency != (slow ? SlowLatency : FastLatency)) begin
      fail($sformatf(
           "tracker %0d answered after %0d cycles, expected %0d",
           trk,
           latency,
           slow ? SlowLatency : FastLatency
           ));
    end
    if (slow != trk_expect_slow[trk]) fail("fault state changed while a lookup was in flight");

    // Entries that fail decoding are lost before the decision
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bad[way]) begin
        model[set].ways[way].valid = 1'b0;
        model[set].ways[way].tag   = '0;
      end
    end

    retired = retired_ways(set);
    locked  = trk_locks_seen[trk];
    hit_way = -1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (model[set].ways[way].valid && model[set].ways[way].tag == tag) hit_way = way;
    end

    prior = (hit_way >= 0) ? model[set].ways[hit_way].holders : holders_none();
    next = model_flow(trk_opcode[trk], prior, int'(trk_src[trk]));
    next_valid = (next.fmt != FMT_INV);

    target = hit_way;
    expect_park = 1'b0;
    // A miss that allocates takes the lowest free way, or parks when the set
    // has none, because no valid way is ever replaced
    if (hit_way < 0 && next_valid) begin
      for (int way = NUM_WAYS - 1; way >= 0; way--) begin
        if (!model[set].ways[way].valid && !retired[way] && !bad[way] && !locked[way]) target = way;
      end
      if (target < 0) expect_park = 1'b1;
    end

    // Compare
    seen_prior = holders_from_state(rsp.prior, well_formed);
    if (!well_formed) fail($sformatf("tracker %0d: prior state badly formed", trk));
    seen_next = holders_from_state(rsp.flow.next, well_formed);
    if (!well_formed) fail($sformatf("tracker %0d: new state badly formed", trk));

    if (rsp.hit != (hit_way >= 0)) begin
      fail($sformatf(
           "tracker %0d line %h: hit %0d, expected %0d", trk, trk_line[trk], rsp.hit, hit_way >= 0
           ));
    end
    if (!holders_equal(seen_prior, prior)) begin
      fail($sformatf(
           "tracker %0d: prior %s, expected %s", trk, holders_text(seen_prior), holders_text(prior)
           ));
    end
    if (!holders_equal(seen_next, next)) begin
      fail($sformatf(
           "tracker %0d %s from %0d: new %s, expected %s",
           trk,
           trk_opcode[trk].name(),
           trk_src[trk],
           holders_text(
               seen_next
           ),
           holders_text(
               next
           )
           ));
    end
    if (rsp.result != (expect_park ? DIR_RES_PARK : DIR_RES_DONE)) begin
      fail($sformatf(
           "tracker %0d: result %s, expected %s",
           trk,
           rsp.result.name(),
           expect_park ? "PARK" : "DONE"
           ));
    end
    if (rsp.loc.valid != (next_valid && !expect_park)) begin
      fail($sformatf("tracker %0d: location valid %0d", trk, rsp.loc.valid));
    end
    if (rsp.loc.valid && (rsp.loc.in_vic || int'(rsp.loc.index) != target)) begin
      fail($sformatf("tracker %0d: location way %0d, expected %0d", trk, rsp.loc.index, target));
    end

    // Update the model
    if (!expect_park && target >= 0) begin
      if (next_valid) begin
        model[set].ways[target].valid   = 1'b1;
        model[set].ways[target].tag     = tag;
        model[set].ways[target].holders = next;
      end else begin
        model[set].ways[target].valid = 1'b0;
      end
      model[set].plru = plru_touch(model[set].plru, target);
    end
    if (rsp.hit) hit_count++;
    if (expect_park) park_count++;

    // The second pass writes the corrected row back, even for a parked miss
    if (slow) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (bad[way]) begin
          bit present;
          present = 1'b0;
          foreach (retired_set[index]) begin
            if (retired_set[index] == set && retired_way[index] == way) present = 1'b1;
          end
          if (!present && retired_set.size() < NUM_RETIRE) begin
            retired_set.push_back(set);
            retired_way.push_back(way);
          end
          expect_ecc_set.push_back(set);
          expect_ecc_way.push_back(way);
        end
        fault_kind[set][way] = 0;
      end
    end

    trk_last_result[trk] = expect_park ? 2 : 1;
    trk_responses[trk]++;
    set_inflight[set]--;
    set_quiet_after[set] = cycle_count + 3;
    if (expect_park) begin
      trk_state[trk] = TrkParked;
      trk_timer[trk] = 4 + $urandom_range(20);
    end else if (rsp.loc.valid) begin
      trk_state[trk]      = TrkLocked;
      trk_lock_valid[trk] = 1'b1;
      trk_lock_set[trk]   = set;
      trk_lock_way[trk]   = target;
      trk_timer[trk]      = $urandom_range(lock_hold_max);
    end else begin
      trk_state[trk] = TrkIdle;
    end
  endfunction

  // ==========================================================================
  // Cycle engine: sample at the rising edge, drive at the falling edge, and
  // let the test sequence act one time unit after the rising edge
  // ==========================================================================

  bit kill_next;
  bit accepted_now;
  int accepted_trk;
  bit engine_on;

  always @(posedge clk) begin
    if (engine_on) sample ();
  end

  always @(negedge clk) begin
    if (engine_on) drive();
  end

  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  function automatic void sample ();
    cycle_count++;
    accepted_now = 1'b0;

    // Uncorrectable reports
    if (rst_n && dir_csr_ecc_valid) begin
      ecc_count++;
      if (expect_ecc_set.size() == 0) begin
        fail($sformatf("unexpected report set %0d way %0d", dir_csr_ecc.set, dir_csr_ecc.way));
      end else begin
        int set;
        int way;
        set = expect_ecc_set.pop_front();
        way = expect_ecc_way.pop_front();
        check_count++;
        if (int'(dir_csr_ecc.set) != set || int'(dir_csr_ecc.way) != way) begin
          fail($sformatf(
               "report set %0d way %0d, expected set %0d way %0d",
               dir_csr_ecc.set,
               dir_csr_ecc.way,
               set,
               way
               ));
        end
      end
    end

    // Parks and their retries do not count as progress, so that a miss
    // parked for good trips the watchdog
    if (rst_n && dir_trk_rsp_valid) begin
      check_response(dir_trk_rsp);
      if (dir_trk_rsp.result != DIR_RES_PARK) last_progress = cycle_count;
    end

    if (rst_n && trk_dir_req_valid && dir_trk_req_ready) begin
      int trk;
      trk = presented_trk;
      accepted_now = 1'b1;
      accepted_trk = trk;
      trk_state[trk] = TrkInflight;
      trk_accept_cycle[trk] = cycle_count;
      trk_expect_slow[trk] = 1'b0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (fault_kind[int'(line_set(trk_line[trk]))][way] != 0) trk_expect_slow[trk] = 1'b1;
      end
      set_inflight[int'(line_set(trk_line[trk]))]++;
      set_touched[int'(line_set(trk_line[trk]))] = 1'b1;
      accepted_count++;
      if (first_accept_cycle < 0) first_accept_cycle = cycle_count;
      last_accept_cycle = cycle_count;
      if (trk_last_result[trk] != 2) last_progress = cycle_count;
      kill_next = ($urandom_range(99) < kill_percent);
    end

    // The design samples the locks in D1, two cycles after acceptance
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkInflight && cycle_count == trk_accept_cycle[index] + 2) begin
        trk_locks_seen[index] = locked_ways(int'(line_set(trk_line[index])));
      end
    end

    if (cycle_count - last_progress > WatchdogCycles) begin
      $fatal(1, "watchdog: no new lookup and no completion for %0d cycles", WatchdogCycles);
    end
  endfunction

  function automatic void drive();
    // Kill in the cycle after acceptance
    trk_dir_kill = 1'b0;
    if (accepted_now && kill_next) begin
      int trk;
      trk = accepted_trk;
      trk_dir_kill = 1'b1;
      kill_count++;
      set_inflight[int'(line_set(trk_line[trk]))]--;
      trk_state[trk] = TrkWaiting;
      kill_next = 1'b0;
    end

    // Lock hold and park wait
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkLocked && !trk_hold_forever[index]) begin
        if (trk_timer[index] > 0) begin
          trk_timer[index]--;
        end else begin
          trk_lock_valid[index] = 1'b0;
          trk_state[index]      = TrkIdle;
        end
      end else if (trk_state[index] == TrkParked) begin
        if (trk_timer[index] > 0) trk_timer[index]--;
        else trk_state[index] = TrkWaiting;
      end
    end

    for (int index = 0; index < NUM_TRK; index++) begin
      trk_dir_lock[index].loc.valid  = trk_lock_valid[index];
      trk_dir_lock[index].loc.in_vic = 1'b0;
      trk_dir_lock[index].loc.index  = $bits(trk_dir_lock[index].loc.index)'(trk_lock_way[index]);
      trk_dir_lock[index].set        = set_idx_t'(trk_lock_set[index]);
    end

    // One waiting tracker is offered each cycle, in turn
    trk_dir_req_valid = 1'b0;
    presented_trk     = -1;
    for (int step = 0; step < NUM_TRK; step++) begin
      int index;
      index = (present_pointer + step) % NUM_TRK;
      if (trk_state[index] == TrkWaiting) begin
        presented_trk = index;
        break;
      end
    end
    if (presented_trk >= 0) begin
      present_pointer    = (presented_trk + 1) % NUM_TRK;
      trk_dir_req_valid  = 1'b1;
      trk_dir_req.op     = DIR_OP_LOOKUP;
      trk_dir_req.trk    = trk_idx_t'(presented_trk);
      trk_dir_req.opcode = trk_opcode[presented_trk];
      trk_dir_req.src_id = trk_src[presented_trk];
      trk_dir_req.line   = trk_line[presented_trk];
      trk_dir_req.replay = (trk_last_result[presented_trk] == 2);
    end else begin
      trk_dir_req = '0;
    end
  endfunction

  // ==========================================================================
  // Jobs
  // ==========================================================================

  function automatic line_t make_line(int set, int tag);
    return {tag_t'(tag), set_idx_t'(set)};
  endfunction

  function automatic int free_tracker();
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkIdle) return index;
    end
    return -1;
  endfunction

  function automatic int idle_count();
    int count;
    count = 0;
    for (int index = 0; index < NUM_TRK; index++) count += int'(trk_state[index] == TrkIdle);
    return count;
  endfunction

  // Ways of the set whose line the model knows and no tracker is using
  function automatic void known_ways(int set, ref int ways[$]);
    ways.delete();
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (model[set].ways[way].valid && fault_kind[set][way] == 0 && !line_busy(
              {model[set].ways[way].tag, set_idx_t'(set)}
          ))
        ways.push_back(way);
    end
  endfunction

  // One holder of a known line of the set, or -1 when there is none. A coarse
  // line gives a core of one of its groups.
  function automatic int known_holder(int set, output line_t line);
    int       ways    [$];
    int       way;
    int       cores   [$];
    holders_t holders;
    known_ways(set, ways);
    if (ways.size() == 0) return -1;
    way     = ways[$urandom_range(ways.size()-1)];
    line    = {model[set].ways[way].tag, set_idx_t'(set)};
    holders = model[set].ways[way].holders;
    for (int core = 0; core < 64; core++) begin
      if (holders.fmt == FMT_COARSE ? holders.groups[core/4] : holders.cores[core]) begin
        cores.push_back(core);
      end
    end
    if (cores.size() == 0) return -1;
    return cores[$urandom_range(cores.size()-1)];
  endfunction

  // Frees a way in the set of a parked tracker: the only holder of a line
  // gives it up, or a non-caching request invalidates the line
  task automatic free_parked_way();
    int       parked  [$];
    int       ways    [$];
    int       trk;
    int       set;
    int       way;
    int       source;
    line_t    line;
    holders_t holders;
    req_op_e  opcode;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkParked) parked.push_back(index);
    end
    trk = free_tracker();
    if (parked.size() == 0 || trk < 0) return;
    set = int'(line_set(trk_line[parked[$urandom_range(parked.size()-1)]]));
    known_ways(set, ways);
    if (ways.size() == 0) return;
    way     = ways[$urandom_range(ways.size()-1)];
    line    = {model[set].ways[way].tag, set_idx_t'(set)};
    holders = model[set].ways[way].holders;
    if (holders.fmt != FMT_COARSE && count_bits(holders.cores) == 1 && $urandom_range(1) == 0) begin
      for (int core = 0; core < 64; core++) begin
        if (holders.cores[core]) source = core;
      end
      opcode = ($urandom_range(1) == 0) ? REQ_EVICT : REQ_WRITE_BACK_FULL;
    end else begin
      source = 64 + $urandom_range(7);
      case ($urandom_range(
          3
      ))
        0: opcode = REQ_WRITE_UNIQUE_FULL;
        1: opcode = REQ_WRITE_UNIQUE_PTL;
        2: opcode = REQ_ATOMIC_SWAP;
        default: opcode = REQ_ATOMIC_STORE;
      endcase
    end
    start_job(trk, line, opcode, source, 1'b0);
    free_count++;
  endtask

  // A new job drops the lock of the previous one
  task automatic start_job(int trk, line_t line, req_op_e opcode, int source, bit hold);
    trk_lock_valid[trk]   = 1'b0;
    trk_line[trk]         = line;
    trk_opcode[trk]       = opcode;
    trk_src[trk]          = node_id_t'(source);
    trk_hold_forever[trk] = hold;
    trk_last_result[trk]  = 0;
    trk_state[trk]        = TrkWaiting;
  endtask

  task automatic wait_tracker(int trk);
    int start;
    start = cycle_count;
    while (trk_state[trk] == TrkWaiting || trk_state[trk] == TrkInflight) begin
      cycle();
      if (cycle_count - start > WatchdogCycles) $fatal(1, "tracker %0d never finished", trk);
    end
  endtask

  task automatic run_op(int trk, line_t line, req_op_e opcode, int source, bit hold,
                        int expect_result);
    start_job(trk, line, opcode, source, hold);
    wait_tracker(trk);
    if (trk_last_result[trk] != expect_result) begin
      fail(
          $sformatf(
          "tracker %0d: result %0d, the test expected %0d", trk, trk_last_result[trk], expect_result
          ));
    end
  endtask

  // Next response of a tracker that is parked or retrying
  task automatic await_retry(int trk, int expect_result);
    int start;
    int responses;
    start     = cycle_count;
    responses = trk_responses[trk];
    while (trk_responses[trk] == responses) begin
      cycle();
      if (cycle_count - start > WatchdogCycles) $fatal(1, "tracker %0d never retried", trk);
    end
    if (trk_last_result[trk] != expect_result) begin
      fail($sformatf(
           "tracker %0d: retry result %0d, the test expected %0d",
           trk,
           trk_last_result[trk],
           expect_result
           ));
    end
  endtask

  task automatic release_lock(int trk);
    trk_hold_forever[trk] = 1'b0;
    trk_timer[trk]        = 0;
  endtask

  task automatic release_all();
    for (int index = 0; index < NUM_TRK; index++) release_lock(index);
  endtask

  task automatic drain(bit free_ways = 1'b0);
    int start;
    bit busy;
    start = cycle_count;
    do begin
      cycle();
      if (free_ways && $urandom_range(3) == 0) free_parked_way();
      busy = 1'b0;
      for (int index = 0; index < NUM_TRK; index++) begin
        if (trk_state[index] == TrkWaiting || trk_state[index] == TrkInflight ||
            trk_state[index] == TrkParked)
          busy = 1'b1;
      end
      if (cycle_count - start > 20 * WatchdogCycles) $fatal(1, "drain did not finish");
    end while (busy);
    repeat (8) cycle();
  endtask

  // ==========================================================================
  // Backdoor
  // ==========================================================================

  task automatic read_row(int set, output dir_row_t row);
    logic [ROW_W-1:0] bits;
    u_dut.u_ram.backdoor_read(set_idx_t'(set), bits);
    row = dir_row_t'(bits);
  endtask

  task automatic write_row(int set, dir_row_t row);
    u_dut.u_ram.backdoor_write(set_idx_t'(set), ROW_W'(row));
  endtask

  // Flip bits of one entry, or write a spare format with good check bits
  task automatic inject(int set, int way, int kind);
    dir_row_t              row;
    bit       [CodedW-1:0] coded;
    while (!set_quiet(set)) cycle();
    if (fault_kind[set][way] != 0) return;
    read_row(set, row);
    coded = row.ways[way];
    case (kind)
      FaultSingle: coded[$urandom_range(CodedW-1)] ^= 1'b1;
      FaultDouble: begin
        int first;
        int second;
        first  = $urandom_range(CodedW - 1);
        second = (first + 1 + $urandom_range(CodedW - 2)) % CodedW;
        coded[first] ^= 1'b1;
        coded[second] ^= 1'b1;
      end
      default: begin
        entry_t entry;
        entry     = coded[ENTRY_DATA_W-1:0];
        entry.fmt = fmt_e'(3'(6 + $urandom_range(1)));
        coded     = {model_check(entry), entry};
      end
    endcase
    row.ways[way] = coded;
    write_row(set, row);
    fault_kind[set][way] = kind;
    fault_raw[set][way]  = coded;
    set_touched[set]     = 1'b1;
  endtask

  // Row contents after quiescence
  task automatic check_rows(bit touched_only);
    dir_row_t row;
    for (int set = 0; set < NUM_SETS; set++) begin
      if (touched_only && !set_touched[set]) continue;
      read_row(set, row);
      check_count++;
      if (row.plru != model[set].plru) begin
        fail($sformatf("set %0d: PLRU %h, expected %h", set, row.plru, model[set].plru));
      end
      for (int way = 0; way < NUM_WAYS; way++) begin
        bit [CodedW-1:0] expected;
        if (fault_kind[set][way] != 0) begin
          expected = fault_raw[set][way];
        end else begin
          bit [ENTRY_DATA_W-1:0] data;
          data     = model_entry_data(model[set].ways[way]);
          expected = {model_check(data), data};
        end
        if (row.ways[way] !== expected) begin
          bit       well_formed;
          holders_t holders;
          holders = holders_from_state({row.ways[way].entry.fmt, row.ways[way].entry.sharers},
                                       well_formed);
          // Pointer order is free, so compare the holders when the bits differ
          if (fault_kind[set][way] == 0 && model[set].ways[way].valid && well_formed &&
              row.ways[way].entry.tag == model[set].ways[way].tag &&
              holders_equal(
                  holders, model[set].ways[way].holders
              ) && row.ways[way].check == model_check(
                  row.ways[way].entry
              )) begin
            continue;
          end
          fail($sformatf(
               "set %0d way %0d: row holds %h, expected %h", set, way, row.ways[way], expected));
        end
      end
    end
  endtask

  // ==========================================================================
  // Test scripts: the directed tests queue their steps, and one executor runs
  // them, so that each step has a single call site
  // ==========================================================================

  typedef enum int {
    CmdNote,
    CmdOp,
    CmdStart,
    CmdRelease,
    CmdReleaseAll,
    CmdInject,
    CmdCheckRows,
    CmdDrain,
    CmdWait,
    CmdKills,
    CmdRetired,
    CmdReset,
    CmdRandom,
    CmdStream,
    CmdRetry
  } command_e;

  typedef struct {
    command_e kind;
    int       trk;
    int       set;
    int       tag;
    req_op_e  opcode;
    int       source;
    bit       hold;
    int       expect_result;
    int       count;
    string    text;
  } command_t;

  command_t script[$];

  function automatic command_t command(command_e kind);
    command_t step;
    step.kind          = kind;
    step.trk           = 0;
    step.set           = 0;
    step.tag           = 0;
    step.opcode        = REQ_READ_SHARED;
    step.source        = 0;
    step.hold          = 1'b0;
    step.expect_result = 1;
    step.count         = 0;
    step.text          = "";
    return step;
  endfunction

  function automatic void add_note(string text);
    command_t step;
    step      = command(CmdNote);
    step.text = text;
    script.push_back(step);
  endfunction

  function automatic void add_lookup(command_e kind, int trk, int set, int tag, req_op_e opcode,
                                     int source, bit hold, int expect_result);
    command_t step;
    step               = command(kind);
    step.trk           = trk;
    step.set           = set;
    step.tag           = tag;
    step.opcode        = opcode;
    step.source        = source;
    step.hold          = hold;
    step.expect_result = expect_result;
    script.push_back(step);
  endfunction

  // One lookup from start to response; the tracker keeps any lock if hold is set
  function automatic void add_op(int trk, int set, int tag, req_op_e opcode, int source,
                                 bit hold = 1'b0, int expect_result = 1);
    add_lookup(CmdOp, trk, set, tag, opcode, source, hold, expect_result);
  endfunction

  // A lookup offered without waiting for it
  function automatic void add_start(int trk, int set, int tag, req_op_e opcode, int source);
    add_lookup(CmdStart, trk, set, tag, opcode, source, 1'b0, 0);
  endfunction

  function automatic void add_step(command_e kind, int trk = 0, int set = 0, int tag = 0,
                                   int count = 0);
    command_t step;
    step       = command(kind);
    step.trk   = trk;
    step.set   = set;
    step.tag   = tag;
    step.count = count;
    script.push_back(step);
  endfunction

  function automatic void add_inject(int set, int way, int kind);
    add_step(CmdInject, way, set, kind);
  endfunction

  task automatic run_script();
    while (script.size() > 0) begin
      command_t step;
      step = script.pop_front();
      case (step.kind)
        CmdNote: $display("%s", step.text);
        CmdOp: begin
          run_op(step.trk, make_line(step.set, step.tag), step.opcode, step.source, step.hold,
                 step.expect_result);
        end
        CmdStart:
        start_job(step.trk, make_line(step.set, step.tag), step.opcode, step.source, 1'b0);
        CmdRelease: release_lock(step.trk);
        CmdReleaseAll: release_all();
        CmdInject: inject(step.set, step.trk, step.tag);
        CmdCheckRows: check_rows(1'b1);
        CmdDrain: drain();
        CmdWait: repeat (step.count) cycle();
        CmdKills: kill_percent = step.count;
        CmdReset: reset_and_scrub(step.count, step.tag != 0);
        CmdRandom: test_random(step.count, step.tag != 0);
        CmdStream: test_stream();
        CmdRetry: await_retry(step.trk, step.count);
        CmdRetired: begin
          if (retired_set.size() != step.count) begin
            fail($sformatf("%0d retired ways, expected %0d", retired_set.size(), step.count));
          end
        end
        default: fail("unknown script step");
      endcase
    end
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  task automatic test_flows();
    int set;
    set = 5;
    add_note("flows: one set through the flow table");
    add_op(0, set, 100, REQ_READ_SHARED, 3);
    add_op(0, set, 100, REQ_READ_SHARED, 9);
    add_op(0, set, 100, REQ_READ_SHARED, 12);
    add_op(0, set, 100, REQ_READ_SHARED, 12);
    add_op(0, set, 100, REQ_READ_SHARED, 40);
    add_op(0, set, 100, REQ_READ_SHARED, 41);
    add_op(0, set, 100, REQ_EVICT, 40);
    add_op(0, set, 100, REQ_READ_UNIQUE, 5);
    add_op(0, set, 100, REQ_READ_SHARED, 5);
    add_op(0, set, 100, REQ_CLEAN_UNIQUE, 6);
    add_op(0, set, 100, REQ_EVICT, 7);
    add_op(0, set, 100, REQ_WRITE_BACK_FULL, 6);
    add_op(0, set, 101, REQ_READ_ONCE, 64);
    add_op(0, set, 101, REQ_MAKE_UNIQUE, 20);
    add_op(0, set, 101, REQ_READ_ONCE, 65);
    add_op(0, set, 101, REQ_WRITE_UNIQUE_PTL, 66);
    add_op(0, set, 102, REQ_READ_SHARED, 30);
    add_op(0, set, 102, REQ_READ_SHARED, 31);
    add_op(0, set, 102, REQ_EVICT, 30);
    add_op(0, set, 102, REQ_EVICT, 31);
    add_op(0, set, 103, REQ_READ_SHARED, 1);
    add_op(0, set, 103, REQ_ATOMIC_SWAP, 67);
    add_op(0, set, 104, REQ_WRITE_UNIQUE_FULL, 68);
    add_op(0, set, 104, REQ_EVICT, 2);
    add_op(0, set, 104, REQ_READ_UNIQUE, 2);
    add_op(0, set, 104, REQ_ATOMIC_LOAD, 69);
    add_op(0, set, 105, REQ_READ_SHARED, 8);
    add_op(0, set, 105, REQ_READ_SHARED, 9);
    add_op(0, set, 105, REQ_READ_SHARED, 10);
    add_op(0, set, 105, REQ_WRITE_BACK_FULL, 9);
    add_op(0, set, 105, REQ_READ_SHARED, 44);
    add_op(0, set, 105, REQ_ATOMIC_COMPARE, 70);
    add_op(0, set, 105, REQ_ATOMIC_STORE, 71);
  endtask

  // A full set parks a miss that needs a way, with or without locks, and
  // the retry completes once a lookup leaves one of its lines invalid
  task automatic test_fill_and_park();
    int set;
    set = 9;
    add_note("park: fill a set under locks");
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_op(way, set, 200 + way, REQ_READ_SHARED, way, 1'b1);
    end
    add_op(NUM_WAYS, set, 300, REQ_READ_UNIQUE, 50, 1'b0, 2);
    add_op(NUM_WAYS + 1, set, 301, REQ_EVICT, 50);
    add_op(NUM_WAYS + 1, set, 302, REQ_READ_ONCE, 66);

    // Invalidate the line of a locked way. The directory does not check for
    // this, and it leaves an invalid way that is still locked.
    add_note("park: an invalid way under lock is not free");
    add_op(NUM_WAYS + 1, set, 205, REQ_ATOMIC_SWAP, 67);
    add_step(CmdRetry, NUM_WAYS, .count(2));
    add_step(CmdRelease, 5);
    add_step(CmdWait, .count(3));
    add_step(CmdRetry, NUM_WAYS, .count(1));

    add_note("park: full set without locks");
    add_step(CmdReleaseAll);
    add_step(CmdWait, .count(3));
    add_op(NUM_WAYS + 2, set, 303, REQ_READ_SHARED, 51, 1'b0, 2);
    add_step(CmdRetry, NUM_WAYS + 2, .count(2));

    add_note("park: last holder evicts, the retry allocates");
    add_op(NUM_WAYS + 1, set, 206, REQ_EVICT, 6);
    add_step(CmdRetry, NUM_WAYS + 2, .count(1));

    add_note("park: a remaining sharer keeps the set full");
    add_op(NUM_WAYS + 3, set, 304, REQ_READ_SHARED, 52, 1'b0, 2);
    add_op(NUM_WAYS + 1, set, 210, REQ_READ_SHARED, 40);
    add_op(NUM_WAYS + 1, set, 210, REQ_EVICT, 10);
    add_step(CmdRetry, NUM_WAYS + 3, .count(2));
    add_op(NUM_WAYS + 1, set, 210, REQ_WRITE_BACK_FULL, 40);
    add_step(CmdRetry, NUM_WAYS + 3, .count(1));

    add_note("park: a non-caching request frees a way");
    add_op(NUM_WAYS + 4, set, 305, REQ_READ_SHARED, 53, 1'b1, 2);
    add_op(NUM_WAYS + 1, set, 212, REQ_ATOMIC_STORE, 68);
    add_step(CmdRetry, NUM_WAYS + 4, .count(1));
    add_step(CmdReleaseAll);
    add_step(CmdDrain);
    add_step(CmdCheckRows);
  endtask

  // Requests offered in consecutive cycles
  task automatic test_back_to_back();
    add_note("back to back: same set, other sets and kills");
    for (int index = 0; index < 8; index++) begin
      add_start(index, 17, 400 + index, REQ_READ_SHARED, index);
    end
    add_step(CmdDrain);
    for (int index = 0; index < 8; index++) begin
      add_start(index, 20 + index, 400, REQ_READ_UNIQUE, 10 + index);
    end
    add_step(CmdDrain);
    for (int index = 0; index < 8; index++) begin
      add_start(index, 17 + (index % 2), 400 + index, REQ_EVICT, index);
    end
    add_step(CmdDrain);
    add_step(CmdKills, .count(50));
    for (int index = 0; index < 12; index++) begin
      add_start(index, 30 + (index % 3), 500 + index, REQ_READ_SHARED, index);
    end
    add_step(CmdDrain);
    add_step(CmdKills, .count(0));
  endtask

  // Lookups to distinct sets offered every cycle
  task automatic test_stream();
    int  count;
    real rate;
    count = 2 * NUM_TRK;
    $display("stream: %0d lookups to distinct sets", count);
    first_accept_cycle = -1;
    accepted_count = 0;
    lock_hold_max = 0;
    for (int index = 0; index < count; index++) begin
      int trk;
      trk = index % NUM_TRK;
      if (index == NUM_TRK) begin
        drain();
        first_accept_cycle = -1;
        accepted_count = 0;
      end
      start_job(trk, make_line(64 + index, 600), REQ_READ_SHARED, index % 64, 1'b0);
    end
    drain();
    rate = real'(accepted_count) / real'(last_accept_cycle - first_accept_cycle + 1);
    $display("stream: %0d lookups accepted in %0d cycles, %0.3f a cycle", accepted_count,
             last_accept_cycle - first_accept_cycle + 1, rate);
    if (accepted_count != NUM_TRK || rate < 0.49)
      fail("lookups of distinct sets were not accepted every other cycle");
    lock_hold_max = 40;
  endtask

  // ==========================================================================
  // Fault tests
  // ==========================================================================

  task automatic test_ecc();
    int set;
    add_note("ecc: corrected and uncorrectable entries");

    // Correctable: the line still hits and the row is written back clean
    set = 40;
    add_op(0, set, 700, REQ_READ_SHARED, 3);
    add_op(0, set, 701, REQ_READ_SHARED, 4);
    add_inject(set, 0, FaultSingle);
    add_inject(set, 1, FaultSingle);
    add_inject(set, 7, FaultSingle);
    add_op(0, set, 700, REQ_READ_SHARED, 5);
    add_op(0, set, 701, REQ_READ_SHARED, 6);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Uncorrectable: the line is lost, reported and its way retired
    set = 41;
    add_op(0, set, 710, REQ_READ_SHARED, 3);
    add_op(0, set, 711, REQ_READ_SHARED, 4);
    add_op(0, set, 712, REQ_READ_SHARED, 5);
    add_inject(set, 1, FaultDouble);
    add_op(0, set, 711, REQ_READ_SHARED, 6);
    add_op(0, set, 713, REQ_READ_SHARED, 7);
    add_op(0, set, 714, REQ_READ_SHARED, 7);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Bad ways are retired before the next lookup of the set is read
    set = 46;
    for (int way = 0; way < 6; way++) add_op(0, set, 740 + way, REQ_READ_SHARED, way);
    add_inject(set, 1, FaultDouble);
    add_inject(set, 2, FaultDouble);
    add_inject(set, 3, FaultReserved);
    add_start(0, set, 750, REQ_READ_SHARED, 1);
    add_start(1, set, 751, REQ_READ_SHARED, 1);
    add_start(2, set, 752, REQ_READ_SHARED, 1);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Spare format and several bad entries in one row
    set = 42;
    for (int way = 0; way < 6; way++) add_op(0, set, 720 + way, REQ_READ_UNIQUE, way);
    add_inject(set, 2, FaultReserved);
    add_inject(set, 3, FaultDouble);
    add_inject(set, 5, FaultDouble);
    add_inject(set, 9, FaultDouble);
    add_inject(set, 4, FaultSingle);
    add_op(0, set, 724, REQ_READ_SHARED, 9);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Two bad rows read back to back, so both reports are queued
    add_inject(43, 0, FaultDouble);
    add_inject(43, 1, FaultDouble);
    add_inject(43, 2, FaultDouble);
    add_inject(44, 3, FaultDouble);
    add_inject(44, 6, FaultSingle);
    add_start(0, 43, 730, REQ_READ_SHARED, 1);
    add_start(1, 44, 730, REQ_READ_SHARED, 1);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Three rows with many bad entries offered together
    for (int index = 0; index < 3; index++) begin
      for (int way = 0; way < NUM_WAYS; way += 2) add_inject(60 + index, way, FaultDouble);
      add_start(index, 60 + index, 760, REQ_READ_SHARED, 1);
    end
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // A parked miss on a corrected row still writes the row
    set = 45;
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_op(way, set, 800 + way, REQ_READ_SHARED, way, 1'b1);
    end
    add_inject(set, 3, FaultSingle);
    add_op(NUM_WAYS, set, 900, REQ_READ_SHARED, 60, 1'b0, 2);
    add_step(CmdWait, .count(4));
    add_step(CmdCheckRows);
    add_inject(set, 12, FaultDouble);
    add_op(NUM_WAYS, set, 900, REQ_READ_SHARED, 60, 1'b0, 2);
    add_step(CmdReleaseAll);
    add_step(CmdDrain);
    add_step(CmdCheckRows);

    // Past eight retired ways the table is full and ways stay in service
    for (int index = 0; index < 6; index++) begin
      add_inject(50 + index, index, FaultDouble);
      add_op(0, 50 + index, 950, REQ_READ_SHARED, 1);
    end
    for (int index = 0; index < 4; index++) begin
      add_op(0, 50 + index, 951, REQ_READ_SHARED, 2);
    end
    add_step(CmdDrain);
    add_step(CmdCheckRows);
    add_step(CmdRetired, .count(NUM_RETIRE));
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic test_random(int operations, bit finish = 1'b1);
    int set_pool[6];
    int hot_set;
    int issued;
    int start;
    $display("random: %0d lookups", operations);
    for (int index = 0; index < 6; index++) set_pool[index] = (100 + 37 * index) % NUM_SETS;
    hot_set = set_pool[0];
    issued = 0;
    kill_percent = 5;
    lock_hold_max = 300;
    start = cycle_count;
    while (issued < operations) begin
      int trk;
      cycle();
      // Occasional faults in quiet sets
      if ($urandom_range(199) == 0) begin
        int set;
        set = set_pool[$urandom_range(5)];
        if (set_quiet(set)) inject(set, $urandom_range(NUM_WAYS - 1), 1 + $urandom_range(2));
      end
      // One tracker is kept back to free a way for the parked ones
      if ($urandom_range(99) < 60) begin
        trk = (idle_count() > 1) ? free_tracker() : -1;
        if (trk < 0 || $urandom_range(99) < 10) begin
          free_parked_way();
        end else begin
          int      set;
          int      tag;
          int      pick;
          req_op_e opcode;
          int      source;
          line_t   line;
          pick = $urandom_range(9);
          if (pick < 5) set = hot_set;
          else if (pick < 9) set = set_pool[$urandom_range(5)];
          else set = $urandom_range(NUM_SETS - 1);
          tag  = 1000 + $urandom_range((set == hot_set) ? 39 : 23);
          line = make_line(set, tag);
          if (!line_busy(line)) begin
            pick   = $urandom_range(99);
            source = $urandom_range(63);
            if (pick < 30) opcode = REQ_READ_SHARED;
            else if (pick < 42) opcode = REQ_READ_UNIQUE;
            else if (pick < 48) opcode = REQ_CLEAN_UNIQUE;
            else if (pick < 53) opcode = REQ_MAKE_UNIQUE;
            else if (pick < 63) opcode = REQ_EVICT;
            else if (pick < 75) opcode = REQ_WRITE_BACK_FULL;
            else begin
              source = 64 + $urandom_range(7);
              case ($urandom_range(
                  6
              ))
                0: opcode = REQ_READ_ONCE;
                1: opcode = REQ_READ_ONCE;
                2: opcode = REQ_WRITE_UNIQUE_FULL;
                3: opcode = REQ_WRITE_UNIQUE_PTL;
                4: opcode = REQ_ATOMIC_LOAD;
                5: opcode = REQ_ATOMIC_SWAP;
                default: opcode = REQ_ATOMIC_STORE;
              endcase
            end
            // Most evictions come from a holder of a line in the set
            if ((opcode == REQ_EVICT || opcode == REQ_WRITE_BACK_FULL) && $urandom_range(
                    3
                ) != 0) begin
              line_t known_line;
              int    holder;
              holder = known_holder(set, known_line);
              if (holder >= 0) begin
                line   = known_line;
                source = holder;
              end
            end
            start_job(trk, line, opcode, source, 1'b0);
            issued++;
          end
        end
      end
    end
    if (!finish) return;
    kill_percent = 0;
    drain(1'b1);
    release_all();
    drain(1'b1);
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic reset_state();
    kill_percent       = 0;
    lock_hold_max      = 40;
    present_pointer    = 0;
    presented_trk      = -1;
    first_accept_cycle = -1;
    kill_next          = 1'b0;
    accepted_now       = 1'b0;
    retired_set.delete();
    retired_way.delete();
    expect_ecc_set.delete();
    expect_ecc_way.delete();
    for (int set = 0; set < NUM_SETS; set++) begin
      model[set].plru      = '0;
      set_inflight[set]    = 0;
      set_quiet_after[set] = 0;
      set_touched[set]     = 1'b0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        model[set].ways[way].valid   = 1'b0;
        model[set].ways[way].tag     = '0;
        model[set].ways[way].holders = holders_none();
        fault_kind[set][way]         = 0;
      end
    end
    for (int index = 0; index < NUM_TRK; index++) begin
      trk_state[index]        = TrkIdle;
      trk_lock_valid[index]   = 1'b0;
      trk_lock_set[index]     = 0;
      trk_lock_way[index]     = 0;
      trk_hold_forever[index] = 1'b0;
      trk_timer[index]        = 0;
      trk_responses[index]    = 0;
      trk_dir_lock[index]     = '0;
    end
  endtask

  // The scrub owns the port after reset and writes every row once. A request
  // may be offered from the first cycle after reset and must wait for it.
  task automatic reset_and_scrub(int reset_cycles, bit offer_request);
    int scrub_cycles;
    @(negedge clk);
    engine_on         = 1'b0;
    rst_n             = 1'b0;
    trk_dir_req_valid = 1'b0;
    trk_dir_req       = '0;
    trk_dir_kill      = 1'b0;
    reset_state();
    repeat (reset_cycles) @(negedge clk);
    rst_n              = 1'b1;
    scrub_cycles       = 0;
    trk_dir_req_valid  = offer_request;
    trk_dir_req.op     = DIR_OP_LOOKUP;
    trk_dir_req.opcode = REQ_READ_SHARED;
    trk_dir_req.line   = make_line(3, 77);
    while (!dir_csr_scrub_done) begin
      @(posedge clk);
      if (dir_trk_req_ready) fail("ready before the scrub finished");
      if (dir_trk_rsp_valid || dir_csr_ecc_valid) fail("output valid during the scrub");
      scrub_cycles++;
      if (scrub_cycles > 2 * NUM_SETS) $fatal(1, "scrub did not finish");
      @(negedge clk);
    end
    trk_dir_req_valid = 1'b0;
    trk_dir_req       = '0;
    if (scrub_cycles != NUM_SETS) fail($sformatf("scrub took %0d cycles", scrub_cycles));
    check_rows(1'b0);
    last_progress = cycle_count;
    engine_on     = 1'b1;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    int    operations;

    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("operations=%d", operations)) operations = 3000;

    rst_n = 1'b0;
    trk_dir_req_valid = 1'b0;
    trk_dir_req = '0;
    trk_dir_kill = 1'b0;
    build_code();
    engine_on = 1'b0;
    error_count = 0;
    check_count = 0;
    cycle_count = 0;
    last_progress = 0;
    add_step(CmdReset, .count(3));

    case (test_name)
      "directed": begin
        test_flows();
        test_fill_and_park();
        test_back_to_back();
        add_step(CmdStream);
        add_step(CmdReleaseAll);
        add_step(CmdDrain);
        add_step(CmdCheckRows);
      end
      "ecc": begin
        test_ecc();
        add_step(CmdReleaseAll);
        add_step(CmdDrain);
        add_step(CmdCheckRows);
      end
      "random": begin
        add_step(CmdRandom, .count(operations), .tag(1));
      end
      "reset": begin
        add_step(CmdRandom, .count(operations / 4), .tag(0));
        add_note("reset: in the middle of traffic");
        add_step(CmdReset, .count(2), .tag(1));
        test_flows();
        add_step(CmdRandom, .count(operations / 2), .tag(1));
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    run_script();

    repeat (4) cycle();
    if (expect_ecc_set.size() != 0)
      fail($sformatf("%0d reports never came", expect_ecc_set.size()));

    $display(
        "checks %0d, responses %0d, hits %0d, parks %0d, frees %0d, second passes %0d, kills %0d, reports %0d",
        check_count, response_count, hit_count, park_count, free_count, slow_count, kill_count,
        ecc_count);
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", error_count);
    end
    $finish;
  end

endmodule
