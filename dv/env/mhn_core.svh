// ============================================================================
// mhn_core.svh  Caching requester with a small MESI cache
// ============================================================================

typedef class mhn_scoreboard;

class mhn_cache_line;
  line_addr_t   line;
  cache_state_e state;
  line_data_t   data;
endclass

// One request of a core, from issue to completion
class mhn_core_req;
  req_op_e           opcode;
  line_addr_t        line;
  int                slice;
  int                txn;
  bit                credited;
  bit                retried;
  int                retries;
  int unsigned       issue_cycle;
  int unsigned       done_cycle;
  bit                done;
  resp_err_e         err;

  // Read data
  bit          [1:0] beats;
  line_data_t        data;
  cstate_e           data_resp;
  bit                data_dirty;
  int                data_source;
  bit                lost_copy;
  // A CleanUnique sent with no copy, which breaks a requester rule
  bit                no_copy;
  int                dbid;
  cstate_e           granted;
  bit                got_data;

  // Writeback
  line_data_t        wb_data;

  // Atomics: operand, and the old value expected at the home's final response
  bit                atomic;
  amo_desc_t         amo;
  bit                final_seen;
  amo_value_t        expected_old;
  amo_value_t        old_value;
  bit         [63:0] data_be;
  cstate_e           wb_resp;
  bit                wb_dirty;

  // Stashing: the target named by a StashOnce, and the transaction that an
  // accepted offer opens at its target under the TxnID of the accept
  int                stash_target;
  bit                accepted_stash;

  function new();
    err          = ERR_OK;
    data_resp    = ST_I;
    granted      = ST_I;
    wb_resp      = ST_I;
    dbid         = -1;
    stash_target = -1;
  endfunction
endclass

// Answer to an offer, decided on arrival and sent now or on release
typedef struct {
  int slice;
  int txn;
  bit accept;
  int dbid;
} stash_answer_t;

class mhn_req_item;
  rand int unsigned line_index;
  rand req_op_e     read_opcode;
  rand bit          upgrade;
  rand bit          store;
  rand bit          writeback;
  int unsigned      pool_size;
  int               store_pct;
  int               wb_pct;

  constraint c_line {line_index < pool_size;}
  constraint c_read {
    read_opcode dist {
      REQ_READ_SHARED := 50,
      REQ_READ_UNIQUE := 35,
      REQ_MAKE_UNIQUE := 15
    };
  }
  constraint c_store {
    store dist {
      1'b1 := store_pct,
      1'b0 := 100 - store_pct
    };
  }
  constraint c_wb {
    writeback dist {
      1'b1 := wb_pct,
      1'b0 := 100 - wb_pct
    };
  }
endclass

class mhn_core;

  int              id;
  mhn_cfg          cfg;
  mhn_xbar         xbar;
  mhn_scoreboard   sb;

  mhn_cache_line   lines             [line_addr_t];
  mhn_core_req     by_txn[int];
  mhn_core_req     by_line           [line_addr_t];
  mhn_core_req     retry_queue       [  TB_SLICES] [$];
  int              credits           [  TB_SLICES];
  mhn_core_req     directed          [          $];
  line_addr_t      pool              [          $];
  mhn_req_item     item;

  bit              random_on;
  bit              offline;

  // Answers held back by a test until it releases them
  bit              ack_hold          [line_addr_t];
  mhn_core_req     acks_held         [line_addr_t];
  bit              snoop_hold        [line_addr_t];
  snp_flit_t       snoops_held       [line_addr_t] [$];
  int              requests_left;
  int              next_txn;
  int              fills;
  int unsigned     next_issue;
  int unsigned     slice_turn;

  // Statistics
  int unsigned     issued;
  int unsigned     completed;
  int unsigned     retry_acks;
  int unsigned     credit_grants;
  int unsigned     snoops;
  int unsigned     binv_snoops;
  int unsigned     wb_crossings;
  int unsigned     binv_wb_crossings;
  int unsigned     stores;
  int unsigned     error_responses;
  int unsigned     op_count          [   req_op_e];
  longint unsigned latency_sum       [   req_op_e];
  int unsigned     latency_count     [   req_op_e];

  // Stash target
  stash_policy_e   stash_policy      = STASH_BY_RATE;
  bit              stash_hold;
  bit              stash_quiesced;
  stash_answer_t   stash_held        [          $];
  int              stash_offers;
  int              stash_accepts;
  int              stash_declines;
  int              slice_offers      [  TB_SLICES];
  int              slice_accepts     [  TB_SLICES];
  int              slice_declines    [  TB_SLICES];
  int              offer_count       [line_addr_t];

  function new(int id, mhn_cfg cfg, mhn_xbar xbar, mhn_scoreboard sb);
    this.id   = id;
    this.cfg  = cfg;
    this.xbar = xbar;
    this.sb   = sb;
    item      = new();
  endfunction

  // Environment reset drops every line and transaction
  function void clear();
    lines.delete();
    by_txn.delete();
    by_line.delete();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      retry_queue[slice].delete();
      credits[slice] = 0;
    end
    directed.delete();
    fills      = 0;
    next_issue = 0;
    slice_turn = 0;
    random_on  = 1'b0;
    offline    = 1'b0;
    ack_hold.delete();
    acks_held.delete();
    snoop_hold.delete();
    snoops_held.delete();
    stash_hold     = 1'b0;
    stash_quiesced = 1'b0;
    stash_held.delete();
    stash_offers   = 0;
    stash_accepts  = 0;
    stash_declines = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      slice_offers[slice]   = 0;
      slice_accepts[slice]  = 0;
      slice_declines[slice] = 0;
    end
    offer_count.delete();
  endfunction

  // A core taken offline forgets the requests that wait for a credit. It
  // must have declined offers and finished its accepted stashes before its
  // cache was flushed (rule 15), so one still open here is a test fault.
  function void go_offline();
    if (stash_open()) begin
      mhn_log::error($sformatf("core %0d taken offline with an accepted stash open", id));
    end
    stash_quiesce();
    offline = 1'b1;
    directed.delete();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int index = 0; index < retry_queue[slice].size(); index++) begin
        by_txn.delete(retry_queue[slice][index].txn);
        by_line.delete(retry_queue[slice][index].line);
      end
      retry_queue[slice].delete();
      credits[slice] = 0;
    end
  endfunction

  function cache_state_e state_of(line_addr_t line);
    if (lines.exists(line)) return lines[line].state;
    return CS_I;
  endfunction

  // A held snoop counts as open traffic, so the watchdog sees a hold that a
  // test never releases
  function int outstanding();
    return by_txn.size() + snoops_held.size() + stash_held.size();
  endfunction

  function bit idle();
    return outstanding() == 0 && directed.size() == 0 && (!random_on || requests_left == 0);
  endfunction

  function void set_state(line_addr_t line, cache_state_e state, line_data_t data);
    if (state == CS_I) begin
      lines.delete(line);
    end else begin
      if (!lines.exists(line)) begin
        lines[line]      = new();
        lines[line].line = line;
      end
      lines[line].state = state;
      lines[line].data  = data;
    end
    sb.on_state_change(line);
  endfunction

  function void drop_line(line_addr_t line);
    if (lines.exists(line)) begin
      lines.delete(line);
      sb.on_state_change(line);
    end
  endfunction

  // A drop without an Evict is not seen on the mesh, so the requester
  // checker is told of it
  function void silent_drop(line_addr_t line);
    if (lines.exists(line)) xbar.rule_check.on_silent_drop(id, line);
    drop_line(line);
  endfunction

  // Local write of a line held in E or M
  function void store(line_addr_t line);
    line_data_t value;
    value = sb.new_value(id, line);
    set_state(line, CS_M, value);
    sb.on_store(id, line, value);
    stores++;
  endfunction

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  function int alloc_txn();
    for (int attempt = 0; attempt < 256; attempt++) begin
      int txn;
      txn      = next_txn;
      next_txn = (next_txn + 1) % 256;
      if (!by_txn.exists(txn)) return txn;
    end
    return -1;
  endfunction

  function mhn_core_req issue(req_op_e opcode, line_addr_t line);
    mhn_core_req request;
    request        = new();
    request.opcode = opcode;
    request.line   = line;
    return issue_request(request);
  endfunction

  function mhn_core_req issue_request(mhn_core_req request);
    req_op_e    opcode;
    line_addr_t line;
    opcode              = request.opcode;
    line                = request.line;
    request.slice       = mhn_addr::slice_of_line(line);
    request.txn         = alloc_txn();
    request.issue_cycle = mhn_log::cycle;
    request.dbid        = -1;
    by_txn[request.txn] = request;
    by_line[line]       = request;
    issued++;
    if (op_count.exists(opcode)) op_count[opcode]++;
    else op_count[opcode] = 1;

    case (opcode)
      REQ_EVICT: drop_line(line);
      REQ_WRITE_BACK_FULL: begin
        if (lines.exists(line)) begin
          request.wb_data  = lines[line].data;
          request.wb_dirty = lines[line].state == CS_M;
          request.wb_resp  = request.wb_dirty ? ST_UD : ST_UC;
        end else begin
          request.wb_data  = sb.latest(line);
          request.wb_dirty = 1'b0;
          request.wb_resp  = ST_I;
        end
        drop_line(line);
      end
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE: fills++;
      REQ_CLEAN_UNIQUE: request.no_copy = state_of(line) == CS_I;
      default: ;
    endcase
    send_request(request);
    return request;
  endfunction

  function void send_request(mhn_core_req request);
    req_flit_t flit;
    flit          = '0;
    flit.tgt_id   = node_id_t'(HOME_NODE_BASE + request.slice);
    flit.src_id   = node_id_t'(id);
    flit.txn_id   = txn_id_t'(request.txn);
    flit.opcode   = request.opcode;
    flit.addr     = mhn_addr::pa_of(request.line);
    flit.size     = 3'd6;
    flit.credited = request.credited;
    if (request.atomic) begin
      flit.addr[5:0] = 6'(request.amo.offset);
      flit.size      = 3'(request.amo.size);
      flit.amo_op    = request.amo.amo_op;
    end
    if (request.stash_target >= 0) begin
      flit.size   = 3'(request.stash_target >> 3);
      flit.amo_op = amo_op_e'(request.stash_target & 7);
    end
    xbar.send_req(flit);
    mhn_log::debug($sformatf(
                   "core %0d %s txn %0d %s%s",
                   id,
                   request.opcode.name(),
                   request.txn,
                   mhn_addr::str(
                       request.line
                   ),
                   request.credited ? " credited" : ""
                   ));
  endfunction

  // A request with fields chosen by a test, with no effect on the cache
  function mhn_core_req issue_raw(req_flit_t flit);
    mhn_core_req request;
    request               = new();
    request.opcode        = flit.opcode;
    request.line          = flit.addr[47:6];
    request.slice         = flit.tgt_id - HOME_NODE_BASE;
    request.txn           = alloc_txn();
    request.issue_cycle   = mhn_log::cycle;
    request.credited      = flit.credited;
    by_txn[request.txn]   = request;
    by_line[request.line] = request;
    issued++;
    flit.src_id = node_id_t'(id);
    flit.txn_id = txn_id_t'(request.txn);
    xbar.send_req(flit);
    return request;
  endfunction

  function void finish(mhn_core_req request);
    request.done       = 1'b1;
    request.done_cycle = mhn_log::cycle;
    by_txn.delete(request.txn);
    if (request.accepted_stash) begin
      // Not a request of this core, so it stays out of the latency figures
    end else if (latency_count.exists(request.opcode)) begin
      latency_sum[request.opcode] += request.done_cycle - request.issue_cycle;
      latency_count[request.opcode]++;
    end else begin
      latency_sum[request.opcode]   = request.done_cycle - request.issue_cycle;
      latency_count[request.opcode] = 1;
    end
    if (by_line.exists(request.line) && by_line[request.line] == request) begin
      by_line.delete(request.line);
    end
    completed++;
  endfunction

  // Queue a request for the next free cycle; the caller waits on done
  function mhn_core_req queue_request(req_op_e opcode, line_addr_t line);
    mhn_core_req request;
    request        = new();
    request.opcode = opcode;
    request.line   = line;
    directed.push_back(request);
    return request;
  endfunction

  function mhn_core_req queue_atomic(amo_desc_t amo, line_addr_t line);
    mhn_core_req request;
    request        = new();
    request.opcode = amo.opcode;
    request.line   = line;
    request.atomic = 1'b1;
    request.amo    = amo;
    directed.push_back(request);
    return request;
  endfunction

  // One cycle of requester activity
  function void step();
    if (offline) return;
    if (directed.size() != 0) begin
      if (!by_line.exists(directed[0].line) && by_txn.size() < 255) begin
        void'(issue_request(directed.pop_front()));
      end
      return;
    end
    if (!random_on || requests_left <= 0 || by_txn.size() >= cfg.max_outstanding) return;
    if (cfg.open_loop && cfg.issue_period > 0) begin
      // Paced: one request a period, from a random phase
      if (next_issue == 0) next_issue = mhn_log::cycle + $urandom_range(cfg.issue_period - 1, 0);
      if (mhn_log::cycle >= next_issue) begin
        open_loop_request();
        next_issue += cfg.issue_period;
      end
    end else if (cfg.open_loop) begin
      if ($urandom_range(9999, 0) < cfg.issue_per_10k) open_loop_request();
    end else if (cfg.chance(cfg.issue_pct)) begin
      random_request();
    end
  endfunction

  // WriteBackFull of a dirty line, or ReadShared or ReadUnique of a new
  // random line; clean lines past the cache size are dropped silently
  function void open_loop_request();
    line_addr_t dirty_lines[$];
    line_addr_t line;
    int         slice;
    slice = int'((slice_turn + id) % TB_SLICES);
    item.pool_size = 1;
    item.store_pct = 0;
    item.wb_pct    = cfg.wb_pct;
    if (!item.randomize()) begin
      mhn_log::error($sformatf("core %0d: request item did not randomize", id));
      return;
    end
    if (item.writeback) begin
      foreach (lines[held]) begin
        if (lines[held].state == CS_M && !by_line.exists(held) &&
            (!cfg.balance_slices || mhn_addr::slice_of_line(held) == slice)) begin
          dirty_lines.push_back(held);
        end
      end
      if (dirty_lines.size() != 0) begin
        void'(issue(REQ_WRITE_BACK_FULL, dirty_lines[$urandom_range(dirty_lines.size()-1, 0)]));
        requests_left--;
        slice_turn++;
        return;
      end
    end
    // With balanced slices each core sends its requests to the slices in turn
    line = mhn_addr::line_of(mhn_addr::make_pa(26'($urandom()), 11'($urandom()),
                                               cfg.balance_slices ? slice :
                                                                    $urandom_range(TB_SLICES - 1, 0)));
    if (by_line.exists(line) || lines.exists(line)) return;
    while (lines.size() + fills >= cfg.cache_lines) begin
      line_addr_t clean[$];
      foreach (lines[held])
      if (lines[held].state != CS_M && !by_line.exists(held)) clean.push_back(held);
      if (clean.size() == 0) break;
      silent_drop(clean[$urandom_range(clean.size()-1, 0)]);
    end
    void'(issue(item.upgrade ? REQ_READ_UNIQUE : REQ_READ_SHARED, line));
    requests_left--;
    slice_turn++;
  endfunction

  function void random_request();
    line_addr_t   line;
    cache_state_e state;
    item.pool_size = pool.size();
    item.store_pct = cfg.store_pct;
    item.wb_pct    = cfg.wb_pct;
    if (pool.size() == 0) return;
    if (!item.randomize()) begin
      mhn_log::error($sformatf("core %0d: request item did not randomize", id));
      return;
    end
    line = pool[item.line_index];
    if (by_line.exists(line)) return;

    // A StashOnce from any state, naming any active core
    if (cfg.stash_pct > 0 && cfg.chance(cfg.stash_pct)) begin
      void'(issue_stash($urandom_range(1, 0) ? REQ_STASH_ONCE_UNIQUE : REQ_STASH_ONCE_SHARED, line,
                        $urandom_range(active_cores() - 1, 0)));
      requests_left--;
      return;
    end

    // An atomic from any state; the slice snoops the core's own copy
    if (cfg.atomic_pct > 0 && cfg.chance(cfg.atomic_pct)) begin
      mhn_core_req request;
      request        = new();
      request.amo    = mhn_amo_ref::random_desc();
      request.opcode = request.amo.opcode;
      request.line   = line;
      request.atomic = 1'b1;
      void'(issue_request(request));
      requests_left--;
      return;
    end
    state = state_of(line);
    case (state)
      CS_I: begin
        if (lines.size() + fills >= cfg.cache_lines) begin
          make_room();
        end else begin
          void'(issue(item.read_opcode, line));
          requests_left--;
        end
      end
      CS_S: begin
        if (cfg.chance(cfg.silent_drop_pct)) begin
          silent_drop(line);
        end else begin
          void'(issue(item.upgrade ? REQ_CLEAN_UNIQUE : REQ_EVICT, line));
          requests_left--;
        end
      end
      CS_E: begin
        if (cfg.chance(cfg.silent_drop_pct)) silent_drop(line);
        else if (item.store) store(line);
        else begin
          void'(issue(REQ_EVICT, line));
          requests_left--;
        end
      end
      CS_M: begin
        if (item.writeback) begin
          void'(issue(REQ_WRITE_BACK_FULL, line));
          requests_left--;
        end else if (item.store) begin
          store(line);
        end
      end
      default: ;
    endcase
  endfunction

  // Free a cache line for a fill: WriteBackFull when dirty, else Evict
  function void make_room();
    line_addr_t candidates[$];
    line_addr_t victim;
    foreach (lines[line]) begin
      if (!by_line.exists(line)) candidates.push_back(line);
    end
    if (candidates.size() == 0) return;
    victim = candidates[$urandom_range(candidates.size()-1, 0)];
    if (lines[victim].state == CS_M) void'(issue(REQ_WRITE_BACK_FULL, victim));
    else void'(issue(REQ_EVICT, victim));
    requests_left--;
  endfunction

  // --------------------------------------------------------------------------
  // Flits to the home
  // --------------------------------------------------------------------------

  function void send_rsp(int target, int txn, rsp_op_e opcode, cstate_e resp, bit dirty,
                         int dbid = 0);
    rsp_flit_t flit;
    flit            = '0;
    flit.tgt_id     = node_id_t'(target);
    flit.src_id     = node_id_t'(id);
    flit.txn_id     = txn_id_t'(txn);
    flit.opcode     = opcode;
    flit.dbid       = dbid_t'(dbid);
    flit.resp       = resp;
    flit.pass_dirty = dirty;
    xbar.send_rsp(flit);
  endfunction

  function void send_line(int target, int txn, dat_op_e opcode, cstate_e resp, bit dirty, int dbid,
                          line_data_t data);
    dat_flit_t flit;
    for (int beat = 0; beat < 2; beat++) begin
      flit            = '0;
      flit.tgt_id     = node_id_t'(target);
      flit.src_id     = node_id_t'(id);
      flit.txn_id     = txn_id_t'(txn);
      flit.opcode     = opcode;
      flit.dbid       = dbid_t'(dbid);
      flit.resp       = resp;
      flit.pass_dirty = dirty;
      flit.data_id    = beat[0];
      flit.be         = '1;
      flit.data       = data[beat*256+:256];
      xbar.send_dat(flit);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  function void on_rsp(rsp_flit_t flit);
    mhn_core_req request;
    int          slice;
    slice = mhn_xbar::slice_of_node(flit.src_id);
    if (offline && flit.opcode inside {RSP_CREDIT_GRANT, RSP_RETRY_ACK}) return;

    if (flit.opcode == RSP_CREDIT_GRANT) begin
      credit_grants++;
      if (slice < 0 || slice >= TB_SLICES) begin
        mhn_log::error($sformatf("core %0d: CreditGrant from node %0d", id, flit.src_id));
        return;
      end
      if (retry_queue[slice].size() != 0) resend(retry_queue[slice].pop_front());
      else credits[slice]++;
      return;
    end

    if (!by_txn.exists(flit.txn_id)) begin
      mhn_log::error(
          $sformatf(
          "core %0d: %s for txn %0d, which is not outstanding", id, flit.opcode.name(), flit.txn_id
          ));
      return;
    end
    request = by_txn[flit.txn_id];

    case (flit.opcode)
      RSP_RETRY_ACK: begin
        retry_acks++;
        request.retried = 1'b1;
        request.retries++;
        if (request.credited) begin
          mhn_log::error(
              $sformatf(
              "core %0d: RetryAck for credited %s txn %0d", id, request.opcode.name(), request.txn
              ));
        end
        if (credits[request.slice] > 0) begin
          credits[request.slice]--;
          resend(request);
        end else begin
          retry_queue[request.slice].push_back(request);
        end
      end

      RSP_COMP: begin
        request.err = flit.err;
        if (flit.err != ERR_OK) begin
          error_responses++;
          if (request.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE} &&
              fills > 0) begin
            fills--;
          end
          finish(request);
          return;
        end
        case (request.opcode)
          REQ_EVICT: finish(request);
          REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: begin
            if (flit.resp != ST_I) begin
              mhn_log::error($sformatf("core %0d: Comp %s for %s txn %0d", id, flit.resp.name(),
                                       request.opcode.name(), request.txn));
            end
            finish(request);
          end
          REQ_ATOMIC_STORE: begin
            if (int'(flit.dbid) != request.dbid) begin
              mhn_log::error($sformatf("core %0d: Comp of AtomicStore txn %0d DBID %0d, expected %0d",
                                       id, request.txn, flit.dbid, request.dbid));
            end
            finish(request);
          end
          REQ_CLEAN_UNIQUE: begin
            if (request.no_copy) begin
              // The line stays in I, because this core holds no data for it
              mhn_log::info($sformatf(
                            "core %0d: Comp UC for CleanUnique txn %0d sent with no copy of %s",
                            id, request.txn, mhn_addr::str(request.line)));
            end else if (state_of(request.line) != CS_S) begin
              mhn_log::error($sformatf(
                             "core %0d: Comp without data for CleanUnique txn %0d of %s, copy already lost",
                             id,
                             request.txn,
                             mhn_addr::str(
                                 request.line
                             )
                             ));
            end else begin
              set_state(request.line, CS_E, lines[request.line].data);
            end
            request.granted = flit.resp;
            request.dbid    = flit.dbid;
            send_comp_ack(request);
          end
          REQ_MAKE_UNIQUE: begin
            fills--;
            request.granted = flit.resp;
            request.dbid    = flit.dbid;
            set_state(request.line, CS_E, sb.latest(request.line));
            store(request.line);
            send_comp_ack(request);
          end
          default:
          mhn_log::error($sformatf(
                         "core %0d: Comp for %s txn %0d", id, request.opcode.name(), request.txn));
        endcase
      end

      RSP_DBID: begin
        if (!request.atomic || request.dbid >= 0) begin
          mhn_log::error($sformatf(
                         "core %0d: DBIDResp for %s txn %0d", id, request.opcode.name(), request.txn));
          return;
        end
        request.dbid = flit.dbid;
        send_operand(request);
      end

      RSP_COMP_DBID: begin
        if (request.opcode != REQ_WRITE_BACK_FULL) begin
          mhn_log::error(
              $sformatf(
              "core %0d: CompDBIDResp for %s txn %0d", id, request.opcode.name(), request.txn));
          return;
        end
        request.dbid = flit.dbid;
        send_line(flit.src_id, request.txn, DAT_COPY_BACK_WR_DATA, request.wb_resp, 1'b0, flit.dbid,
                  request.wb_data);
        finish(request);
      end

      default:
      mhn_log::error($sformatf(
                     "core %0d: unexpected %s for txn %0d", id, flit.opcode.name(), flit.txn_id));
    endcase
  endfunction

  function void resend(mhn_core_req request);
    request.credited = 1'b1;
    send_request(request);
  endfunction

  function void on_dat(dat_flit_t flit);
    mhn_core_req request;
    if (flit.opcode != DAT_COMP_DATA) begin
      mhn_log::error($sformatf(
                     "core %0d: unexpected DAT %s from %0d", id, flit.opcode.name(), flit.src_id));
      return;
    end
    if (!by_txn.exists(flit.txn_id)) begin
      mhn_log::error($sformatf(
                     "core %0d: CompData from %0d for txn %0d, which is not outstanding",
                     id,
                     flit.src_id,
                     flit.txn_id
                     ));
      return;
    end
    request = by_txn[flit.txn_id];
    if (request.atomic && request.opcode != REQ_ATOMIC_STORE) begin
      on_atomic_data(request, flit);
      return;
    end
    if (!(request.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE})) begin
      mhn_log::error($sformatf(
                     "core %0d: CompData for %s txn %0d", id, request.opcode.name(), request.txn));
      return;
    end
    if (request.accepted_stash) begin
      on_stash_data(request, flit);
      return;
    end
    if (request.beats[flit.data_id]) begin
      mhn_log::error($sformatf("core %0d: beat %0d of txn %0d twice", id, flit.data_id, request.txn
                     ));
      return;
    end
    if (request.beats != 0 && (flit.resp != request.data_resp || flit.dbid != request.dbid ||
                               flit.src_id != request.data_source)) begin
      mhn_log::error($sformatf(
                     "core %0d: beats of txn %0d disagree on source, Resp or DBID", id, request.txn
                     ));
    end
    request.beats[flit.data_id]         = 1'b1;
    request.data[flit.data_id*256+:256] = flit.data;
    request.data_resp                   = flit.resp;
    request.data_dirty                  = flit.pass_dirty;
    request.data_source                 = flit.src_id;
    request.dbid                        = flit.dbid;
    if (flit.err != ERR_OK) request.err = flit.err;
    if (request.beats != 2'b11) return;

    request.got_data = 1'b1;
    request.granted  = request.data_resp;
    mhn_log::debug($sformatf(
                   "core %0d CompData %s txn %0d %s from %0d err %s",
                   id,
                   request.data_resp.name(),
                   request.txn,
                   mhn_addr::str(
                       request.line
                   ),
                   request.data_source,
                   request.err.name()
                   ));
    if (request.opcode != REQ_CLEAN_UNIQUE) fills--;
    if (request.err == ERR_OK) begin
      cache_state_e state;
      case (request.data_resp)
        ST_SC: state = CS_S;
        ST_UC: state = CS_E;
        ST_UD: state = CS_M;
        default: begin
          state = CS_I;
          mhn_log::error($sformatf(
                         "core %0d: CompData Resp %s for %s txn %0d",
                         id,
                         request.data_resp.name(),
                         request.opcode.name(),
                         request.txn
                         ));
        end
      endcase
      if (request.opcode != REQ_READ_SHARED && state == CS_S) begin
        mhn_log::error(
            $sformatf(
            "core %0d: %s txn %0d granted a shared copy", id, request.opcode.name(), request.txn));
      end
      if (request.data_dirty != (request.data_resp == ST_UD)) begin
        mhn_log::error($sformatf(
                       "core %0d: CompData txn %0d PassDirty %0b with Resp %s",
                       id,
                       request.txn,
                       request.data_dirty,
                       request.data_resp.name()
                       ));
      end
      sb.check_read(id, request.line, request.data, request.data_source, request.opcode);
      set_state(request.line, state, request.data);
      if (cfg.open_loop && state == CS_E) store(request.line);
    end else begin
      error_responses++;
      drop_line(request.line);
    end
    send_comp_ack(request);
  endfunction

  // --------------------------------------------------------------------------
  // Held answers
  // --------------------------------------------------------------------------

  // The CompAck of a read whose line is held waits for release_ack, and the
  // request stays open until then
  function void send_comp_ack(mhn_core_req request);
    if (ack_hold.exists(request.line)) begin
      acks_held[request.line] = request;
      return;
    end
    send_rsp(HOME_NODE_BASE + request.slice, request.txn, RSP_COMP_ACK, ST_I, 1'b0, request.dbid);
    finish(request);
  endfunction

  function void hold_ack(line_addr_t line);
    ack_hold[line] = 1'b1;
  endfunction

  function bit ack_is_held(line_addr_t line);
    return acks_held.exists(line);
  endfunction

  function void release_ack(line_addr_t line);
    mhn_core_req request;
    ack_hold.delete(line);
    if (!acks_held.exists(line)) return;
    request = acks_held[line];
    acks_held.delete(line);
    send_comp_ack(request);
  endfunction

  // Snoops to a held line are kept unanswered, with the cache unchanged,
  // until release_snoops answers them in arrival order
  function void hold_snoops(line_addr_t line);
    snoop_hold[line] = 1'b1;
  endfunction

  function int snoops_waiting(line_addr_t line);
    return snoops_held.exists(line) ? snoops_held[line].size() : 0;
  endfunction

  function void release_snoops(line_addr_t line);
    snp_flit_t waiting[$];
    snoop_hold.delete(line);
    if (!snoops_held.exists(line)) return;
    waiting = snoops_held[line];
    snoops_held.delete(line);
    foreach (waiting[index]) on_snp(waiting[index]);
  endfunction

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  function void send_operand(mhn_core_req request);
    dat_flit_t  flit;
    line_data_t operand;
    bit [63:0]  be;
    operand = mhn_amo_ref::operand_line(request.amo);
    be      = mhn_amo_ref::operand_be(request.amo);
    for (int beat = 0; beat < 2; beat++) begin
      flit         = '0;
      flit.tgt_id  = node_id_t'(HOME_NODE_BASE + request.slice);
      flit.src_id  = node_id_t'(id);
      flit.txn_id  = txn_id_t'(request.txn);
      flit.opcode  = DAT_NON_COPY_BACK_WR_DATA;
      flit.dbid    = dbid_t'(request.dbid);
      flit.resp    = ST_I;
      flit.data_id = beat[0];
      flit.be      = be[beat*32+:32];
      flit.data    = operand[beat*256+:256];
      xbar.send_dat(flit);
    end
  endfunction

  // Called at the home port while the line is still held
  function void home_final(mhn_core_req request, resp_err_e err);
    line_data_t old_line;
    if (request.final_seen) return;
    request.final_seen   = 1'b1;
    old_line             = sb.latest(request.line);
    request.expected_old = mhn_amo_ref::extract(
        old_line, request.amo.offset, mhn_amo_ref::bytes_of(request.amo.size)
    );
    if (err == ERR_OK) sb.on_store(id, request.line, mhn_amo_ref::new_line(request.amo, old_line));
    else sb.lost_lines[request.line] = 1'b1;
  endfunction

  function void on_atomic_data(mhn_core_req request, dat_flit_t flit);
    bit [63:0] expected_be;
    if (request.beats[flit.data_id]) begin
      mhn_log::error($sformatf("core %0d: beat %0d of txn %0d twice", id, flit.data_id, request.txn
                     ));
      return;
    end
    if (!mhn_xbar::is_home(flit.src_id) || flit.resp != ST_I) begin
      mhn_log::error($sformatf("core %0d: CompData of %s txn %0d from node %0d with Resp %s", id,
                               request.opcode.name(), request.txn, flit.src_id, flit.resp.name()));
    end
    request.beats[flit.data_id]          = 1'b1;
    request.data[flit.data_id*256+:256]  = flit.data;
    request.data_be[flit.data_id*32+:32] = flit.be;
    if (flit.err != ERR_OK) request.err = flit.err;
    if (request.beats != 2'b11) return;

    expected_be = mhn_amo_ref::result_be(request.amo);
    if (request.data_be != expected_be) begin
      mhn_log::error($sformatf("core %0d: %s txn %0d CompData BE %h, expected %h", id,
                               mhn_amo_ref::str(request.amo), request.txn, request.data_be,
                               expected_be));
    end
    request.old_value = mhn_amo_ref::extract(
        request.data, request.amo.offset, mhn_amo_ref::bytes_of(request.amo.size)
    );
    if (request.err == ERR_OK && request.old_value != request.expected_old) begin
      mhn_log::error($sformatf("core %0d: %s txn %0d on %s returned old value %h, expected %h",
                               id, mhn_amo_ref::str(request.amo), request.txn,
                               mhn_addr::str(request.line), request.old_value,
                               request.expected_old));
    end
    if (request.err != ERR_OK) error_responses++;
    finish(request);
  endfunction

  // --------------------------------------------------------------------------
  // Snoops
  // --------------------------------------------------------------------------

  // A pending writeback answers as if the line were still held
  function void on_snp(snp_flit_t flit);
    line_addr_t   line;
    cache_state_e state;
    mhn_core_req  writeback;
    line_data_t   data;
    bit           dirty;
    line = flit.addr;
    if (flit.opcode == SNP_STASH) begin
      on_offer(flit);
      return;
    end
    if (snoop_hold.exists(line)) begin
      snoops_held[line].push_back(flit);
      return;
    end
    snoops++;
    state = state_of(line);
    mhn_log::debug($sformatf(
                   "core %0d got %s txn %0d %s in %s from %0d",
                   id,
                   flit.opcode.name(),
                   flit.txn_id,
                   mhn_addr::str(
                       line
                   ),
                   state.name(),
                   flit.src_id
                   ));
    writeback = null;
    if (by_line.exists(
            line
        ) && by_line[line].opcode == REQ_WRITE_BACK_FULL && by_line[line].wb_resp != ST_I) begin
      writeback = by_line[line];
      state     = writeback.wb_resp == ST_UD ? CS_M : CS_S;
      data      = writeback.wb_data;
      wb_crossings++;
    end else if (state != CS_I) begin
      data = lines[line].data;
    end

    if (flit.txn_id >= SNP_TXN_BINV_BASE) begin
      binv_snoops++;
      if (writeback != null) binv_wb_crossings++;
    end

    // A forwarding snoop to a line in SC is answered as for UC
    if (flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE} && state == CS_S) begin
      mhn_log::error(
          $sformatf("core %0d: %s for %s held in SC", id, flit.opcode.name(), mhn_addr::str(line)));
      state = CS_E;
    end
    dirty = state == CS_M;

    case (flit.opcode)
      SNP_SHARED_FWD: begin
        if (state == CS_E || state == CS_M) begin
          send_line(flit.fwd_nid, flit.fwd_txn_id, DAT_COMP_DATA, ST_SC, 1'b0, flit.txn_id, data);
          if (dirty) begin
            send_line(flit.src_id, flit.txn_id, DAT_SNP_RESP_DATA_FWDED, ST_SC, 1'b1, 0, data);
          end else begin
            send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP_FWDED, ST_SC, 1'b0);
          end
          if (writeback != null) begin
            writeback.wb_resp  = ST_SC;
            writeback.wb_dirty = 1'b0;
          end else begin
            set_state(line, CS_S, data);
          end
        end else begin
          send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_I, 1'b0);
        end
      end

      SNP_UNIQUE_FWD: begin
        if (state == CS_E || state == CS_M) begin
          send_line(flit.fwd_nid, flit.fwd_txn_id, DAT_COMP_DATA, dirty ? ST_UD : ST_UC, dirty,
                    flit.txn_id, data);
          send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP_FWDED, ST_I, 1'b0);
          if (writeback != null) begin
            writeback.wb_resp  = ST_I;
            writeback.wb_dirty = 1'b0;
          end else begin
            drop_line(line);
          end
        end else begin
          send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_I, 1'b0);
        end
      end

      SNP_INVALIDATE: begin
        send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_I, 1'b0);
        if (writeback != null) begin
          writeback.wb_resp  = ST_I;
          writeback.wb_dirty = 1'b0;
        end else begin
          mark_lost(line);
          drop_line(line);
        end
      end

      SNP_UNIQUE: begin
        if (dirty) begin
          send_line(flit.src_id, flit.txn_id, DAT_SNP_RESP_DATA, ST_I, 1'b1, 0, data);
        end else begin
          send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_I, 1'b0);
        end
        if (writeback != null) begin
          writeback.wb_resp  = ST_I;
          writeback.wb_dirty = 1'b0;
        end else begin
          mark_lost(line);
          drop_line(line);
        end
      end

      SNP_ONCE: begin
        if (state != CS_I) begin
          send_line(flit.src_id, flit.txn_id, DAT_SNP_RESP_DATA, dirty ? ST_UD : ST_UC, 1'b0, 0,
                    data);
        end else begin
          send_rsp(flit.src_id, flit.txn_id, RSP_SNP_RESP, ST_I, 1'b0);
        end
      end

      default:
      mhn_log::error($sformatf("core %0d: snoop opcode %0d from %0d", id, flit.opcode, flit.src_id
                     ));
    endcase
  endfunction

  function void mark_lost(line_addr_t line);
    if (by_line.exists(line) && by_line[line].opcode == REQ_CLEAN_UNIQUE) begin
      by_line[line].lost_copy = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stashing
  // --------------------------------------------------------------------------

  function int active_cores();
    if (cfg.cores_active < 1) return 1;
    if (cfg.cores_active > NUM_CORES) return NUM_CORES;
    return cfg.cores_active;
  endfunction

  // StashOnce for a line in any state (rule 16). While another request of
  // the core is open for the line it waits in the directed queue (rule 6).
  function mhn_core_req issue_stash(req_op_e opcode, line_addr_t line, int target);
    mhn_core_req request;
    if (!op_is_stash_once(opcode)) begin
      mhn_log::error($sformatf("core %0d: issue_stash with %s", id, opcode.name()));
    end
    request              = new();
    request.opcode       = opcode;
    request.line         = line;
    request.stash_target = target;
    if (by_line.exists(line) || directed.size() != 0) begin
      directed.push_back(request);
      return request;
    end
    return issue_request(request);
  endfunction

  // Rule 15: from here on every offer is declined
  function void stash_quiesce();
    stash_quiesced = 1'b1;
    xbar.rule_check.on_stash_quiesce(id);
  endfunction

  // A core brought back online may accept again
  function void stash_resume();
    stash_quiesced = 1'b0;
    xbar.rule_check.on_stash_resume(id);
  endfunction

  // An accept reserves its TxnID at once, so a held accept counts as open
  function bit stash_open();
    foreach (by_txn[txn]) if (by_txn[txn].accepted_stash) return 1'b1;
    return 1'b0;
  endfunction

  function int offers_seen(line_addr_t line);
    return offer_count.exists(line) ? offer_count[line] : 0;
  endfunction

  // Rule 12: a copy in any state, a request of the line still open (retried,
  // Evict or WriteBackFull, own StashOnce before its Comp, accepted stash),
  // or a full cache
  function bit must_decline(line_addr_t line);
    return offline || stash_quiesced || lines.exists(line) || by_line.exists(line) ||
        lines.size() + fills >= cfg.cache_lines || by_txn.size() >= 255;
  endfunction

  function bit wants_stash();
    case (stash_policy)
      STASH_ACCEPT:  return 1'b1;
      STASH_DECLINE: return 1'b0;
      default:       return cfg.chance(cfg.stash_accept_pct);
    endcase
  endfunction

  // The accept opens a transaction under a fresh TxnID u, which holds the
  // line and a place in the cache until its CompAck (rule 13)
  function void on_offer(snp_flit_t flit);
    line_addr_t    line;
    stash_answer_t answer;
    line          = flit.addr;
    answer.slice  = mhn_xbar::slice_of_node(flit.src_id);
    answer.txn    = flit.txn_id;
    answer.dbid   = 0;
    answer.accept = !must_decline(line) && wants_stash();
    if (answer.slice < 0 || answer.slice >= TB_SLICES) begin
      mhn_log::error($sformatf("core %0d: SnpStash from node %0d", id, flit.src_id));
      return;
    end
    stash_offers++;
    slice_offers[answer.slice]++;
    offer_count[line] = offers_seen(line) + 1;
    if (answer.accept) begin
      mhn_core_req request;
      request                = new();
      request.opcode         = REQ_READ_UNIQUE;
      request.line           = line;
      request.slice          = answer.slice;
      request.txn            = alloc_txn();
      request.issue_cycle    = mhn_log::cycle;
      request.accepted_stash = 1'b1;
      by_txn[request.txn]    = request;
      by_line[line]          = request;
      fills++;
      answer.dbid = request.txn;
      stash_accepts++;
      slice_accepts[answer.slice]++;
    end else begin
      stash_declines++;
      slice_declines[answer.slice]++;
    end
    mhn_log::debug($sformatf("core %0d %s offer of %s from slice %0d txn %0d%s", id,
                             answer.accept ? "accepts" : "declines", mhn_addr::str(line),
                             answer.slice, answer.txn,
                             answer.accept ? $sformatf(" as txn %0d", answer.dbid) : ""));
    if (stash_hold) stash_held.push_back(answer);
    else send_stash_answer(answer);
  endfunction

  function void send_stash_answer(stash_answer_t answer);
    send_rsp(HOME_NODE_BASE + answer.slice, answer.txn,
             answer.accept ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, ST_I, 1'b0, answer.dbid);
  endfunction

  function void stash_release();
    stash_answer_t waiting[$];
    waiting = stash_held;
    stash_held.delete();
    foreach (waiting[index]) send_stash_answer(waiting[index]);
  endfunction

  // Held answers are dropped unsent and their accepts given up, for tests
  // that answer the offer with send_stash_answer_raw instead
  function void stash_discard();
    foreach (stash_held[index]) begin
      if (stash_held[index].accept && by_txn.exists(stash_held[index].dbid)) begin
        mhn_core_req request;
        request = by_txn[stash_held[index].dbid];
        by_txn.delete(request.txn);
        if (by_line.exists(request.line) && by_line[request.line] == request) begin
          by_line.delete(request.line);
        end
        fills--;
      end
    end
    stash_held.delete();
  endfunction

  // An answer flit of any content, past the core's own bookkeeping. The
  // requester checker still sees it, so a test that breaks a rule with it sets
  // rule_check.allowed_violations.
  function void send_stash_answer_raw(int slice, int txn, rsp_op_e opcode, resp_err_e err,
                                      int dbid);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE + slice);
    flit.src_id = node_id_t'(id);
    flit.txn_id = txn_id_t'(txn);
    flit.opcode = opcode;
    flit.dbid   = dbid_t'(dbid);
    flit.resp   = ST_I;
    flit.err    = err;
    xbar.send_rsp(flit);
  endfunction

  // Rule 14: install in the state that CompData carries, then CompAck with
  // its DBID. A poisoned line is dropped at once, which the directory allows.
  function void on_stash_data(mhn_core_req request, dat_flit_t flit);
    cache_state_e state;
    if (request.beats[flit.data_id]) begin
      mhn_log::error($sformatf("core %0d: beat %0d of stash txn %0d twice", id, flit.data_id,
                               request.txn));
      return;
    end
    if (request.beats != 0 && (flit.resp != request.data_resp || flit.dbid != request.dbid ||
                               flit.src_id != request.data_source)) begin
      mhn_log::error($sformatf(
                     "core %0d: beats of stash txn %0d disagree on source, Resp or DBID", id,
                     request.txn));
    end
    request.beats[flit.data_id]         = 1'b1;
    request.data[flit.data_id*256+:256] = flit.data;
    request.data_resp                   = flit.resp;
    request.data_dirty                  = flit.pass_dirty;
    request.data_source                 = flit.src_id;
    request.dbid                        = flit.dbid;
    if (flit.err != ERR_OK) request.err = flit.err;
    if (request.beats != 2'b11) return;

    request.got_data = 1'b1;
    request.granted  = request.data_resp;
    fills--;
    mhn_log::debug($sformatf("core %0d stash CompData %s txn %0d %s from %0d err %s", id,
                             request.data_resp.name(), request.txn, mhn_addr::str(request.line),
                             request.data_source, request.err.name()));
    if (request.err != ERR_OK) begin
      error_responses++;
      xbar.rule_check.on_silent_drop(id, request.line);
      send_comp_ack(request);
      return;
    end
    case (request.data_resp)
      ST_SC: state = CS_S;
      ST_UC: state = CS_E;
      ST_UD: state = CS_M;
      default: begin
        state = CS_I;
        mhn_log::error($sformatf("core %0d: stash CompData Resp %s txn %0d", id,
                                 request.data_resp.name(), request.txn));
      end
    endcase
    if (request.data_dirty != (request.data_resp == ST_UD)) begin
      mhn_log::error($sformatf("core %0d: stash CompData txn %0d PassDirty %0b with Resp %s", id,
                               request.txn, request.data_dirty, request.data_resp.name()));
    end
    sb.check_stash_read(id, request.line, request.data, request.data_source);
    if (state != CS_I) set_state(request.line, state, request.data);
    send_comp_ack(request);
  endfunction

endclass
