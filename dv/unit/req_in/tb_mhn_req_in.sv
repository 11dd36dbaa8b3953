// ============================================================================
// tb_mhn_req_in.sv : Unit test of the request intake
// ============================================================================

module tb_mhn_req_in;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam slice_idx_t SliceIndex = 5'd13;
  localparam node_id_t NodeId = 7'd109;
  localparam int WatchdogLimit = 3000;
  localparam int RandomCycles = 20000;
  localparam int MaxOutstanding = 6;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           req_in_valid;
  logic                           req_in_ready;
  req_flit_t                      req_in_flit;
  logic                           csr_req_open;
  logic           [NUM_CORES-1:0] csr_offline_mask;
  logic           [  NUM_TRK-1:0] trk_req_free;
  req_trk_alloc_t                 req_trk_alloc;
  logic                           req_trk_rsp_valid;
  req_rsp_t                       req_trk_rsp;
  logic                           trk_req_rsp_ready;
  logic                           req_csr_accept;
  logic                           req_csr_retry;
  logic                           req_csr_err_valid;
  req_err_log_t                   req_csr_err;

  mhn_req_in u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .strap_slice_idx  (SliceIndex),
      .strap_node_id    (NodeId),
      .req_in_valid     (req_in_valid),
      .req_in_ready     (req_in_ready),
      .req_in_flit      (req_in_flit),
      .csr_req_open     (csr_req_open),
      .csr_offline_mask (csr_offline_mask),
      .trk_req_free     (trk_req_free),
      .req_trk_alloc    (req_trk_alloc),
      .req_trk_rsp_valid(req_trk_rsp_valid),
      .req_trk_rsp      (req_trk_rsp),
      .trk_req_rsp_ready(trk_req_rsp_ready),
      .req_csr_accept   (req_csr_accept),
      .req_csr_retry    (req_csr_retry),
      .req_csr_err_valid(req_csr_err_valid),
      .req_csr_err      (req_csr_err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef enum int {
    OUT_ACCEPT,
    OUT_RETRY,
    OUT_ERROR
  } outcome_e;

  typedef struct {
    outcome_e outcome;
    node_id_t tgt;
    txn_id_t  txn;
  } expected_rsp_t;

  int                            error_count;
  int                            cycle;
  int                            idle_cycles;
  req_flit_t                     send_queue      [      $];
  req_flit_t                     intake_queue    [      $];
  expected_rsp_t                 rsp_expected    [      $];
  req_flit_t                     waiting         [NUM_REQ] [$];
  int                            owed            [NUM_REQ];
  int                            granted         [NUM_REQ];
  int                            stale_grants    [NUM_REQ];
  int                            outstanding     [NUM_REQ];
  int                            grant_log       [      $];
  outcome_e                      outcome_log     [      $];
  req_err_e                      kind_log        [      $];
  bit                            busy            [NUM_TRK];
  bit                            auto_release;
  int                            release_percent;
  int                            ready_percent;
  int                            send_percent;
  logic          [NUM_CORES-1:0] offline_seen;
  int                            accepts;
  int                            retries;
  int                            errors;
  int                            grants;
  int                            stashes;

  // Slice of an address, from the architecture's fold
  function automatic slice_idx_t slice_of(pa_t addr);
    slice_idx_t fold;
    fold = addr[10:6];
    for (int low = 11; low < 48; low += 5) begin
      fold ^= slice_idx_t'(addr >> low);
    end
    return fold;
  endfunction

  function automatic pa_t owned_addr(pa_t seed);
    pa_t addr;
    addr       = seed;
    addr[10:6] = '0;
    addr[10:6] = SliceIndex ^ slice_of(addr);
    return addr;
  endfunction

  function automatic bit is_core_op(logic [4:0] op);
    return op >= 5'h01 && op <= 5'h06;
  endfunction

  function automatic bit is_io_op(logic [4:0] op);
    return op >= 5'h07 && op <= 5'h09;
  endfunction

  function automatic bit is_atomic_op(logic [4:0] op);
    return op >= 5'h0a && op <= 5'h0d;
  endfunction

  // WriteUniqueFullStash and WriteUniquePtlStash are I/O requests
  function automatic bit is_write_stash_op(logic [4:0] op);
    return op == 5'h10 || op == 5'h11;
  endfunction

  // StashOnceUnique and StashOnceShared come from either class
  function automatic bit is_stash_once_op(logic [4:0] op);
    return op == 5'h12 || op == 5'h13;
  endfunction

  function automatic bit is_defined_op(logic [4:0] op);
    return is_core_op(op) || is_io_op(op) || is_atomic_op(op) || is_write_stash_op(op) ||
        is_stash_once_op(op);
  endfunction

  // Expected field-check result; -1 when every check passes
  function automatic int expected_error(req_flit_t flit, logic [NUM_CORES-1:0] offline);
    int src;
    bit core;
    bit io;
    int size;
    bit size_ok;
    logic [4:0] op;
    src  = flit.src_id;
    op   = flit.opcode;
    core = src < 64;
    io   = src >= 64 && src < 72;
    size = flit.size;
    // Reporting priority of the specification
    if (!is_defined_op(op)) return int'(REQERR_OPCODE);
    if (!(core || io)) return int'(REQERR_SOURCE);
    if ((core && (is_io_op(op) || is_write_stash_op(op))) || (io && is_core_op(op))) begin
      return int'(REQERR_CLASS);
    end
    if (core && offline[src]) return int'(REQERR_OFFLINE);
    if (slice_of(flit.addr) != SliceIndex) return int'(REQERR_ADDRESS);
    if (is_atomic_op(op)) begin
      size_ok = (op == 5'h0d) ? (size >= 1 && size <= 4) : (size <= 3);
      if (!size_ok || (flit.addr % (64'd1 << size)) != 0) return int'(REQERR_ATOMIC);
    end
    if (flit.credited && granted[src] == 0) return int'(REQERR_CREDIT);
    return -1;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(negedge clk) begin
    if (!req_in_valid || req_in_ready) begin
      if (send_queue.size() != 0 && $urandom_range(99) < send_percent) begin
        req_in_valid <= 1'b1;
        req_in_flit  <= send_queue[0];
      end else begin
        req_in_valid <= 1'b0;
        req_in_flit  <= req_flit_t'({$urandom, $urandom, $urandom});
      end
    end
    trk_req_rsp_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic send(node_id_t src, logic [4:0] op, pa_t addr, logic credited = 1'b0,
                      logic [2:0] size = 3'd0);
    req_flit_t flit;
    flit          = '0;
    flit.tgt_id   = NodeId;
    flit.src_id   = src;
    flit.txn_id   = txn_id_t'($urandom);
    flit.opcode   = req_op_e'(op);
    flit.addr     = addr;
    flit.size     = size;
    flit.amo_op   = amo_op_e'($urandom_range(7));
    flit.credited = credited;
    send_queue.push_back(flit);
    if (src < NUM_REQ) outstanding[src]++;
  endtask

  // Stash request with its target core in bits 6:1
  task automatic send_stash(node_id_t src, logic [4:0] op, pa_t addr, core_id_t target,
                            logic credited = 1'b0);
    send(src, op, addr, credited, target[5:3]);
    send_queue[$].amo_op = amo_op_e'(target[2:0]);
  endtask

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      intake_queue.delete();
      rsp_expected.delete();
      if (req_in_ready !== 1'b0 || req_trk_rsp_valid !== 1'b0) begin
        $error("ready or valid high in reset");
        error_count++;
      end
    end else begin
      cycle++;
      idle_cycles++;

      // Outcome of the request in I1
      if (req_csr_accept || req_csr_retry || req_csr_err_valid) begin
        req_flit_t flit;
        int        kind;
        idle_cycles = 0;
        if (intake_queue.size() == 0) begin
          $error("outcome with no request in the intake");
          error_count++;
        end else begin
          flit = intake_queue.pop_front();
          kind = expected_error(flit, csr_offline_mask);
          if (flit.src_id < NUM_REQ) outstanding[flit.src_id]--;
          // A credited request from a core that went offline may see either check
          if (flit.credited && flit.src_id < 64 && csr_offline_mask[flit.src_id] &&
              kind == int'(REQERR_CREDIT) && req_csr_err_valid &&
              req_csr_err.kind == REQERR_OFFLINE) begin
            kind = int'(REQERR_OFFLINE);
          end
          if (kind >= 0) begin
            if (!req_csr_err_valid || req_csr_err.kind != req_err_e'(kind)) begin
              $error(
                  "src %0d op %h: expected error kind %0d, got accept %b retry %b err %b kind %0d",
                  flit.src_id, flit.opcode, kind, req_csr_accept, req_csr_retry, req_csr_err_valid,
                  req_csr_err.kind);
              error_count++;
            end
            if (req_csr_err.src_id !== flit.src_id || req_csr_err.opcode !== flit.opcode ||
                req_csr_err.addr !== flit.addr) begin
              $error("error log fields differ from the request");
              error_count++;
            end
            rsp_expected.push_back('{OUT_ERROR, flit.src_id, flit.txn_id});
            outcome_log.push_back(OUT_ERROR);
            kind_log.push_back(req_err_e'(kind));
            errors++;
          end else if (flit.credited) begin
            if (!req_csr_accept) begin
              $error("credited request from %0d not accepted", flit.src_id);
              error_count++;
            end
            outcome_log.push_back(OUT_ACCEPT);
          end else if (req_csr_err_valid) begin
            $error("src %0d op %h: unexpected error kind %0d", flit.src_id, flit.opcode,
                   req_csr_err.kind);
            error_count++;
          end else begin
            outcome_log.push_back(req_csr_accept ? OUT_ACCEPT : OUT_RETRY);
          end
          // Credit use: accepted or refused, a credited request spends its grant
          if (flit.credited && flit.src_id < NUM_REQ && granted[flit.src_id] > 0) begin
            granted[flit.src_id]--;
          end
          if (req_csr_accept) begin
            accepts++;
            if (!req_trk_alloc.valid || !trk_req_free[req_trk_alloc.trk] ||
                busy[req_trk_alloc.trk]) begin
              $error("allocation of tracker %0d that is not free", req_trk_alloc.trk);
              error_count++;
            end
            if (req_trk_alloc.src_id !== flit.src_id || req_trk_alloc.txn_id !== flit.txn_id ||
                req_trk_alloc.opcode !== flit.opcode ||
                req_trk_alloc.line !== flit.addr[47:11] ||
                req_trk_alloc.offset !== flit.addr[5:0] || req_trk_alloc.size !== flit.size ||
                req_trk_alloc.amo_op !== flit.amo_op) begin
              $error("allocation fields differ from the request");
              error_count++;
            end
            if (is_write_stash_op(flit.opcode) || is_stash_once_op(flit.opcode)) begin
              stashes++;
              if (req_stash_tgt(req_trk_alloc.size, req_trk_alloc.amo_op) !== flit[6:1]) begin
                $error("stash target %0d of the allocation, request bits 6:1 hold %0d",
                       req_stash_tgt(req_trk_alloc.size, req_trk_alloc.amo_op), flit[6:1]);
                error_count++;
              end
            end
            busy[req_trk_alloc.trk] = 1'b1;
          end
          if (req_csr_retry) begin
            retries++;
            owed[flit.src_id]++;
            waiting[flit.src_id].push_back(flit);
            outstanding[flit.src_id]++;
            rsp_expected.push_back('{OUT_RETRY, flit.src_id, flit.txn_id});
          end
        end
      end else if (req_trk_alloc.valid) begin
        $error("allocation without an accept");
        error_count++;
      end

      // REQ handshake
      if (req_in_valid && req_in_ready) begin
        intake_queue.push_back(req_in_flit);
        void'(send_queue.pop_front());
      end

      // RSP out
      if (req_trk_rsp_valid && trk_req_rsp_ready) begin
        idle_cycles = 0;
        if (req_trk_rsp.opcode == RSP_CREDIT_GRANT) begin
          int target;
          target = req_trk_rsp.tgt_id;
          grants++;
          grant_log.push_back(target);
          if (req_trk_rsp.txn_id !== '0 || req_trk_rsp.err !== ERR_OK || target >= NUM_REQ) begin
            $error("malformed CreditGrant to %0d", target);
            error_count++;
          end else if (stale_grants[target] > 0) begin
            stale_grants[target]--;
          end else if (owed[target] == 0) begin
            $error("CreditGrant to %0d, which is owed nothing", target);
            error_count++;
          end else begin
            owed[target]--;
            granted[target]++;
            if (waiting[target].size() != 0) begin
              req_flit_t flit;
              flit          = waiting[target].pop_front();
              flit.credited = 1'b1;
              send_queue.push_back(flit);
            end
          end
        end else if (rsp_expected.size() == 0) begin
          $error("unexpected response opcode %h", req_trk_rsp.opcode);
          error_count++;
        end else begin
          expected_rsp_t expected;
          expected = rsp_expected.pop_front();
          if (req_trk_rsp.tgt_id !== expected.tgt || req_trk_rsp.txn_id !== expected.txn ||
              req_trk_rsp.opcode !== ((expected.outcome == OUT_ERROR) ? RSP_COMP : RSP_RETRY_ACK) ||
              req_trk_rsp.err !== ((expected.outcome == OUT_ERROR) ? ERR_NDERR : ERR_OK)) begin
            $error("response %p, expected %p", req_trk_rsp, expected);
            error_count++;
          end
        end
      end

      // Offline: owed credits are cancelled, grants already queued may still arrive
      for (int core = 0; core < NUM_CORES; core++) begin
        if (csr_offline_mask[core] && !offline_seen[core]) begin
          stale_grants[core] += owed[core];
          owed[core]    = 0;
          granted[core] = 0;
          outstanding[core] -= waiting[core].size();
          waiting[core].delete();
        end else if (!csr_offline_mask[core] && offline_seen[core]) begin
          stale_grants[core] = 0;
        end
      end
      offline_seen = csr_offline_mask;

      // Trackers complete
      if (auto_release) begin
        for (int index = 0; index < NUM_TRK; index++) begin
          if (busy[index] && $urandom_range(999) < release_percent * 10) busy[index] = 1'b0;
        end
      end
      for (int index = 0; index < NUM_TRK; index++) trk_req_free[index] <= !busy[index];

      if (send_queue.size() == 0 && intake_queue.size() == 0 && rsp_expected.size() == 0) begin
        idle_cycles = 0;
      end
      if (idle_cycles > WatchdogLimit) begin
        $fatal(1, "no progress for %0d cycles (send %0d, intake %0d, responses %0d)", idle_cycles,
               send_queue.size(), intake_queue.size(), rsp_expected.size());
      end
    end
  end

  // ==========================================================================
  // Helpers for the sequences
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    while (send_queue.size() != 0 || intake_queue.size() != 0 || rsp_expected.size() != 0 ||
           req_trk_rsp_valid) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "sequence did not drain");
    end
    wait_cycles(4);
  endtask

  task automatic set_busy_all(bit value);
    @(negedge clk);
    for (int index = 0; index < NUM_TRK; index++) busy[index] = value;
  endtask

  task automatic free_one(int index);
    @(negedge clk);
    busy[index] = 1'b0;
  endtask

  function automatic int first_busy();
    for (int index = 0; index < NUM_TRK; index++) if (busy[index]) return index;
    return -1;
  endfunction

  task automatic expect_last(outcome_e outcome, string what);
    if (outcome_log.size() == 0 || outcome_log[$] != outcome) begin
      $error("%s: last outcome %s, expected %s", what,
             (outcome_log.size() == 0) ? "none" : outcome_log[$].name(), outcome.name());
      error_count++;
    end
  endtask

  task automatic expect_grants(int expected[$], string what);
    if (grant_log != expected) begin
      $error("%s: grants %p, expected %p", what, grant_log, expected);
      error_count++;
    end
    grant_log.delete();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    csr_req_open = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    req_in_valid = 1'b0;
    rst_n = 1'b1;
    for (int index = 0; index < NUM_REQ; index++) begin
      owed[index] = 0;
      granted[index] = 0;
      stale_grants[index] = 0;
      outstanding[index] = 0;
      waiting[index].delete();
    end
    send_queue.delete();
    grant_log.delete();
    outcome_log.delete();
    kind_log.delete();
  endtask

  // ==========================================================================
  // Directed sequences
  // ==========================================================================

  task automatic run_field_checks();
    pa_t good;
    pa_t bad;
    good = owned_addr(48'h0_4a21_07c0);
    bad  = good ^ 48'h40;
    // Each kind alone, then kinds that meet, which the lower code reports
    send(7'd3, 5'h01, good);
    send(7'd3, 5'h00, good);
    send(7'd3, 5'h0e, good);
    send(7'd3, 5'h1f, bad);
    send(7'd3, 5'h07, good);
    send(7'd66, 5'h02, good);
    send(7'd66, 5'h09, bad);
    send(7'd72, 5'h01, good);
    send(7'd127, 5'h07, bad);
    send(7'd9, 5'h05, bad);
    send(7'd70, 5'h08, bad);
    // Atomics: legal ones from either class are accepted, and a bad size or
    // alignment is refused
    send(7'd4, 5'h0b, good | 48'h8, 1'b0, 3'd3);
    send(7'd65, 5'h0a, good | 48'h4, 1'b0, 3'd3);
    send(7'd65, 5'h0c, good | 48'h2, 1'b0, 3'd4);
    send(7'd65, 5'h0d, good | 48'h10, 1'b0, 3'd4);
    send(7'd65, 5'h0d, good | 48'h10, 1'b0, 3'd0);
    send(7'd65, 5'h0d, good | 48'h10, 1'b0, 3'd5);
    send(7'd65, 5'h0d, good | 48'h08, 1'b0, 3'd4);
    send(7'd4, 5'h0a, good | 48'h1, 1'b0, 3'd0);
    // Stash requests. Write stashes come from I/O requesters only, StashOnce
    // from either class, and the target bits are never checked, not even as
    // an atomic size. 0x0f and 0x14 stay undefined.
    send_stash(7'd64, 5'h10, good, 6'd0);
    send_stash(7'd71, 5'h11, good | 48'h3f, 6'd63);
    send_stash(7'd12, 5'h12, good | 48'h21, 6'd12);
    send_stash(7'd12, 5'h13, good, 6'd47);
    send_stash(7'd66, 5'h12, good | 48'h7, 6'd41);
    send_stash(7'd69, 5'h13, good, 6'd56);
    send_stash(7'd12, 5'h10, good, 6'd3);
    send_stash(7'd63, 5'h11, good, 6'd63);
    send_stash(7'd40, 5'h10, bad, 6'd5);
    send_stash(7'd67, 5'h11, bad, 6'd5);
    send_stash(7'd13, 5'h12, bad, 6'd63);
    send_stash(7'd90, 5'h13, good, 6'd1);
    send(7'd3, 5'h0f, good);
    send(7'd66, 5'h14, good);
    // Credit without a grant, offline core
    send(7'd20, 5'h01, good, 1'b1);
    send(7'd68, 5'h07, good, 1'b1);
    @(negedge clk);
    csr_offline_mask[30] = 1'b1;
    send(7'd30, 5'h01, good);
    send(7'd30, 5'h08, good);
    send_stash(7'd30, 5'h12, good, 6'd30);
    send_stash(7'd30, 5'h10, good, 6'd2);
    send(7'd31, 5'h03, good);
    send_stash(7'd65, 5'h10, good, 6'd30, 1'b1);
    wait_quiet();
    csr_offline_mask[30] = 1'b0;
    if (errors < 27) begin
      $error("field checks: only %0d errors seen", errors);
      error_count++;
    end
  endtask

  task automatic run_credit_order();
    int  expected[$];
    pa_t good;
    good = owned_addr(48'h1234_5678_9a00);
    // Every tracker busy: uncredited requests are retried
    set_busy_all(1'b1);
    wait_cycles(3);
    send(7'd5, 5'h01, good);
    send(7'd70, 5'h07, good);
    send(7'd12, 5'h02, good);
    send(7'd0, 5'h01, good);
    wait_quiet();
    if (retries != 4) begin
      $error("credit order: %0d retries, expected 4", retries);
      error_count++;
    end
    // One freed tracker at a time: grants go round-robin from requester 0
    for (int step = 0; step < 4; step++) begin
      free_one(step);
      wait_cycles(30);
      wait_quiet();
    end
    expected = '{0, 5, 12, 70};
    expect_grants(expected, "credit order");
    // New uncredited requests wait while credits are owed
    send(7'd3, 5'h01, good);
    send(7'd71, 5'h07, good);
    send(7'd40, 5'h01, good);
    wait_quiet();
    free_one(10);
    wait_cycles(20);
    wait_quiet();
    send(7'd50, 5'h01, good);
    wait_quiet();
    expect_last(OUT_RETRY, "uncredited while credits are owed");
    free_one(11);
    free_one(12);
    free_one(13);
    wait_cycles(40);
    wait_quiet();
    // The pointer stands after 70, so the order wraps
    expected = '{71, 3, 40, 50};
    expect_grants(expected, "credit order after wrap");
    set_busy_all(1'b0);
    wait_cycles(5);
    wait_quiet();
  endtask

  task automatic run_offline_cancel();
    int  expected[$];
    pa_t good;
    good = owned_addr(48'h0_0000_1000);
    set_busy_all(1'b1);
    wait_cycles(3);
    send(7'd12, 5'h01, good);
    send(7'd12, 5'h02, good);
    send(7'd20, 5'h01, good);
    wait_quiet();
    // Core 12 goes offline with two owed credits
    @(negedge clk);
    csr_offline_mask[12] = 1'b1;
    wait_cycles(3);
    free_one(0);
    free_one(1);
    wait_cycles(30);
    wait_quiet();
    expected = '{20};
    expect_grants(expected, "offline cancels owed credits");
    // The second freed tracker is not reserved, so an uncredited request gets it
    send(7'd21, 5'h01, good);
    wait_quiet();
    expect_last(OUT_ACCEPT, "tracker left after offline");
    // A core holding a granted credit goes offline: its tracker returns
    set_busy_all(1'b1);
    wait_cycles(3);
    send(7'd33, 5'h01, good);
    wait_quiet();
    waiting[33].delete();
    free_one(5);
    wait_cycles(20);
    wait_quiet();
    expected = '{33};
    expect_grants(expected, "grant before offline");
    send(7'd22, 5'h01, good);
    wait_quiet();
    expect_last(OUT_RETRY, "reserved tracker is held");
    free_one(6);
    wait_cycles(20);
    wait_quiet();
    void'(grant_log.pop_front());
    @(negedge clk);
    csr_offline_mask[33] = 1'b1;
    wait_cycles(5);
    send(7'd23, 5'h01, good);
    wait_quiet();
    expect_last(OUT_ACCEPT, "offline returns the reservation");
    @(negedge clk);
    csr_offline_mask = '0;
    set_busy_all(1'b0);
    wait_cycles(5);
    wait_quiet();
  endtask

  task automatic run_credited_error();
    int  expected[$];
    pa_t good;
    good = owned_addr(48'h7_0000_2000);
    set_busy_all(1'b1);
    wait_cycles(3);
    send(7'd44, 5'h01, good);
    wait_quiet();
    waiting[44].delete();
    free_one(7);
    wait_cycles(20);
    wait_quiet();
    expected = '{44};
    expect_grants(expected, "grant for the credited error");
    // The credited resend fails the address check and gives its tracker back
    send(7'd44, 5'h01, good ^ 48'h40, 1'b1);
    wait_quiet();
    if (kind_log.size() == 0 || kind_log[$] != REQERR_ADDRESS) begin
      $error("credited request with a bad address not refused");
      error_count++;
    end
    send(7'd45, 5'h01, good);
    wait_quiet();
    expect_last(OUT_ACCEPT, "reservation returned by a refused credited request");
    set_busy_all(1'b0);
    wait_cycles(5);
    wait_quiet();
  endtask

  task automatic run_lowest_free();
    pa_t good;
    good = owned_addr(48'h5_0000_3000);
    // Trackers 0 and 9 free: the request takes tracker 0
    set_busy_all(1'b1);
    @(negedge clk);
    busy[0] = 1'b0;
    busy[9] = 1'b0;
    wait_cycles(3);
    send(7'd6, 5'h01, good);
    wait_quiet();
    expect_last(OUT_ACCEPT, "request with two free trackers");
    if (!busy[0] || busy[9]) begin
      $error("lowest free: tracker 0 busy %b, tracker 9 busy %b, expected 1 and 0", busy[0],
             busy[9]);
      error_count++;
    end
    set_busy_all(1'b0);
    wait_cycles(5);
    wait_quiet();
  endtask

  task automatic run_grant_wrap();
    int  expected[$];
    pa_t good;
    good = owned_addr(48'h6_0000_4000);
    // The pointer stands after 44, and requester 0 alone is owed
    set_busy_all(1'b1);
    wait_cycles(3);
    send(7'd0, 5'h01, good);
    wait_quiet();
    expect_last(OUT_RETRY, "request from 0 with every tracker busy");
    free_one(2);
    wait_cycles(20);
    wait_quiet();
    expected = '{0};
    expect_grants(expected, "grant that wraps to requester 0");
    set_busy_all(1'b0);
    wait_cycles(5);
    wait_quiet();
  endtask

  task automatic run_backpressure();
    pa_t good;
    int  held;
    good = owned_addr(48'h3_3333_0000);
    ready_percent = 0;
    for (int index = 0; index < 8; index++) send(7'd72, 5'h01, good);
    held = 0;
    repeat (40) begin
      @(posedge clk);
      if (req_in_valid && !req_in_ready) held++;
    end
    if (held < 30) begin
      $error("REQ not held while RSP out is stalled (%0d cycles)", held);
      error_count++;
    end
    ready_percent = 100;
    wait_quiet();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic run_random();
    pa_t addr;
    auto_release    = 1'b1;
    release_percent = 2;
    ready_percent   = 80;
    send_percent    = 90;
    for (int step = 0; step < RandomCycles; step++) begin
      @(negedge clk);
      if (step % 2000 == 0) begin
        release_percent = $urandom_range(1, 6);
        ready_percent   = $urandom_range(40, 100);
      end
      if (step % 3000 == 1500) begin
        csr_offline_mask[$urandom_range(63)] = 1'b1;
      end
      if (step % 3000 == 2900) begin
        csr_offline_mask = '0;
      end
      if (send_queue.size() < 4 && $urandom_range(99) < 70) begin
        int         src;
        logic [4:0] op;
        int         pick;
        src  = $urandom_range(NUM_REQ - 1);
        pick = $urandom_range(99);
        if (pick < 2) src = $urandom_range(72, 127);
        if (src < NUM_REQ && outstanding[src] >= MaxOutstanding) continue;
        if (src < 64) op = 5'($urandom_range(1, 6));
        else op = 5'($urandom_range(7, 9));
        pick = $urandom_range(99);
        if (pick < 3) op = 5'($urandom_range(10, 31));
        else if (pick < 5) op = 5'($urandom_range(7, 9)) - ((src < 64) ? 5'd0 : 5'd6);
        else if (pick < 9) op = 5'($urandom_range(18, 19));
        else if (pick < 12) op = 5'($urandom_range(16, 17));
        addr = owned_addr({$urandom, $urandom});
        if ($urandom_range(99) < 3) addr ^= 48'h40 << $urandom_range(4);
        send(node_id_t'(src), op, addr, 1'b0, 3'($urandom_range(4)));
      end
    end
    // Drain: every owed credit must be granted and used
    csr_offline_mask = '0;
    release_percent  = 5;
    ready_percent    = 100;
    repeat (WatchdogLimit) begin
      int pending;
      @(posedge clk);
      pending = 0;
      for (int index = 0; index < NUM_REQ; index++) pending += waiting[index].size() + owed[index];
      if (pending == 0 && send_queue.size() == 0 && intake_queue.size() == 0) break;
    end
    wait_quiet();
    for (int index = 0; index < NUM_REQ; index++) begin
      if (owed[index] != 0 || waiting[index].size() != 0) begin
        $error("requester %0d still owed %0d credits", index, owed[index]);
        error_count++;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    csr_req_open     = 1'b0;
    error_count      = 0;
    cycle            = 0;
    idle_cycles      = 0;
    req_in_valid     = 1'b0;
    req_in_flit      = '0;
    csr_offline_mask = '0;
    offline_seen     = '0;
    trk_req_free     = '0;
    auto_release     = 1'b0;
    release_percent  = 0;
    ready_percent    = 100;
    send_percent     = 100;
    accepts          = 0;
    retries          = 0;
    errors           = 0;
    grants           = 0;
    stashes          = 0;
    for (int index = 0; index < NUM_TRK; index++) busy[index] = 1'b0;
    do_reset();

    // REQ stays closed until the registers open it
    send(7'd1, 5'h01, owned_addr(48'h40_0000));
    wait_cycles(10);
    if (intake_queue.size() != 0) begin
      $error("request taken before csr_req_open");
      error_count++;
    end
    @(negedge clk);
    csr_req_open = 1'b1;
    wait_quiet();

    run_field_checks();
    retries = 0;
    run_credit_order();
    run_offline_cancel();
    run_credited_error();
    run_lowest_free();
    run_grant_wrap();
    run_backpressure();

    // Reset in mid-traffic, then a request in the first cycle after it
    send_percent = 100;
    for (int index = 0; index < 4; index++) send(7'd2, 5'h01, owned_addr(48'h8000 * index));
    wait_cycles(2);
    do_reset();
    for (int index = 0; index < NUM_TRK; index++) busy[index] = 1'b0;
    csr_req_open = 1'b1;
    send(7'd2, 5'h01, owned_addr(48'h1_0000));
    wait_quiet();
    expect_last(OUT_ACCEPT, "first request after reset");

    run_offline_meets_use();
    run_random();

    $display("accepts %0d, retries %0d, errors %0d, grants %0d, stashes allocated %0d", accepts,
             retries, errors, grants, stashes);
    if (stashes == 0) begin
      $error("no stash request was allocated");
      error_count++;
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

  // ==========================================================================
  // Offline against a credited request
  // ==========================================================================

  // A core takes a granted credit and its credited resend reaches the intake
  // while software marks it offline. The mark is swept over the cycles around
  // the handshake, so that in one of them the cancellation of its credits and
  // the use of its credit fall in the same cycle. The resend either takes the
  // reserved tracker or is refused, and a refusal must give the reservation
  // back, which an uncredited request then finds free.
  task automatic run_offline_meets_use();
    int  expected[$];
    pa_t good;
    good = owned_addr(48'h2_0000_5000);
    for (int offset = 0; offset < 6; offset++) begin
      set_busy_all(1'b1);
      wait_cycles(3);
      send(7'd50, 5'h01, good);
      wait_quiet();
      waiting[50].delete();
      free_one(offset);
      wait_cycles(20);
      wait_quiet();
      expected = '{50};
      expect_grants(expected, "grant before the offline sweep");
      @(negedge clk);
      send(7'd50, 5'h01, good, 1'b1);
      repeat (offset) @(negedge clk);
      csr_offline_mask[50] = 1'b1;
      wait_cycles(5);
      wait_quiet();
      if (outcome_log.size() != 0 && outcome_log[$] == OUT_ERROR) begin
        send(7'd51, 5'h01, good);
        wait_quiet();
        expect_last(OUT_ACCEPT, $sformatf("reservation back after offline at offset %0d", offset));
        waiting[51].delete();
      end
      @(negedge clk);
      csr_offline_mask = '0;
      set_busy_all(1'b0);
      wait_cycles(5);
      wait_quiet();
    end
  endtask

endmodule
