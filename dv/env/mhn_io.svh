// ============================================================================
// mhn_io.svh  Non-caching I/O requester
// ============================================================================

// One request of an I/O requester, from issue to completion
class mhn_io_req;
  req_op_e            opcode;
  line_addr_t         line;
  int                 slice;
  int                 txn;
  bit                 credited;
  bit                 retried;
  int                 retries;
  int unsigned        issue_cycle;
  int unsigned        done_cycle;
  bit                 done;
  resp_err_e          err;
  bit                 raw;

  // Write data and byte enables over the whole line
  line_data_t         wr_data;
  bit          [63:0] wr_be;
  bit                 data_sent;
  int                 dbid;
  int unsigned        dbid_cycle;

  // ReadOnce data
  bit          [ 1:0] beats;
  line_data_t         data;
  cstate_e            data_resp;
  int                 data_dbid;

  // Atomics: the old value expected when the home sends the final response
  bit                 atomic;
  amo_desc_t          amo;
  bit                 final_seen;
  amo_value_t         expected_old;
  amo_value_t         old_value;
  bit          [63:0] data_be;

  // Stash target core of a stash request
  int                 stash_target;

  function new();
    err          = ERR_OK;
    dbid         = -1;
    data_dbid    = -1;
    data_resp    = ST_I;
    stash_target = -1;
  endfunction
endclass

class mhn_io;

  int            id;
  mhn_cfg        cfg;
  mhn_xbar       xbar;
  mhn_scoreboard sb;

  mhn_io_req     by_txn[int];
  mhn_io_req     retry_queue     [TB_SLICES] [$];
  int            credits         [TB_SLICES];
  mhn_io_req     directed        [        $];
  line_addr_t    pool            [        $];

  bit            random_on;
  int            requests_left;
  int            issue_per_10k;
  int            next_txn;

  // Statistics
  int unsigned   issued;
  int unsigned   completed;
  int unsigned   retry_acks;
  int unsigned   credit_grants;
  int unsigned   error_responses;
  int unsigned   atomics_done;
  int unsigned   op_count        [ req_op_e];

  function new(int id, mhn_cfg cfg, mhn_xbar xbar, mhn_scoreboard sb);
    this.id   = id;
    this.cfg  = cfg;
    this.xbar = xbar;
    this.sb   = sb;
  endfunction

  function void clear();
    by_txn.delete();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      retry_queue[slice].delete();
      credits[slice] = 0;
    end
    directed.delete();
    random_on     = 1'b0;
    requests_left = 0;
  endfunction

  function int outstanding();
    return by_txn.size();
  endfunction

  function bit idle();
    return by_txn.size() == 0 && directed.size() == 0 && (!random_on || requests_left == 0);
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

  static function bit is_write(req_op_e opcode);
    return opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL_STASH,
                          REQ_WRITE_UNIQUE_PTL_STASH};
  endfunction

  // Write data of a new request; partial writes get random byte enables
  function void fill_write(mhn_io_req request);
    request.wr_data = sb.new_value(id, request.line);
    if (request.opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_FULL_STASH}) begin
      request.wr_be = '1;
    end else begin
      request.wr_be = {$urandom(), $urandom()};
      case ($urandom_range(
          5, 0
      ))
        0: request.wr_be[31:0] = '0;
        1: request.wr_be[63:32] = '0;
        2: request.wr_be = 64'(1) << $urandom_range(63, 0);
        default: ;
      endcase
    end
  endfunction

  function mhn_io_req make_request(req_op_e opcode, line_addr_t line);
    mhn_io_req request;
    request        = new();
    request.opcode = opcode;
    request.line   = line;
    if (is_write(opcode)) fill_write(request);
    return request;
  endfunction

  // Any of the four stash requests, sent at once
  function mhn_io_req issue_stash(req_op_e opcode, line_addr_t line, int target);
    mhn_io_req request;
    if (!is_stash_op(opcode)) begin
      mhn_log::error($sformatf("io %0d: issue_stash with %s", id, opcode.name()));
    end
    request              = make_request(opcode, line);
    request.stash_target = target;
    return issue_request(request);
  endfunction

  function mhn_io_req issue_request(mhn_io_req request);
    request.slice       = mhn_addr::slice_of_line(request.line);
    request.txn         = alloc_txn();
    request.issue_cycle = mhn_log::cycle;
    by_txn[request.txn] = request;
    issued++;
    if (op_count.exists(request.opcode)) op_count[request.opcode]++;
    else op_count[request.opcode] = 1;
    send_request(request);
    return request;
  endfunction

  function void send_request(mhn_io_req request);
    req_flit_t flit;
    flit          = '0;
    flit.tgt_id   = node_id_t'(HOME_NODE_BASE + request.slice);
    flit.src_id   = node_id_t'(id);
    flit.txn_id   = txn_id_t'(request.txn);
    flit.opcode   = request.opcode;
    flit.addr     = mhn_addr::pa_of(request.line);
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
                   "io %0d %s txn %0d %s%s",
                   id,
                   request.opcode.name(),
                   request.txn,
                   mhn_addr::str(
                       request.line
                   ),
                   request.credited ? " credited" : ""
                   ));
  endfunction

  // A request with fields chosen by a test; it expects only an error Comp
  function mhn_io_req issue_raw(req_flit_t flit);
    mhn_io_req request;
    request             = new();
    request.opcode      = flit.opcode;
    request.line        = flit.addr[47:6];
    request.slice       = flit.tgt_id - HOME_NODE_BASE;
    request.txn         = alloc_txn();
    request.issue_cycle = mhn_log::cycle;
    request.credited    = flit.credited;
    request.raw         = 1'b1;
    by_txn[request.txn] = request;
    issued++;
    flit.src_id = node_id_t'(id);
    flit.txn_id = txn_id_t'(request.txn);
    xbar.send_req(flit);
    return request;
  endfunction

  function mhn_io_req make_atomic(amo_desc_t amo, line_addr_t line);
    mhn_io_req request;
    request         = new();
    request.opcode  = amo.opcode;
    request.line    = line;
    request.atomic  = 1'b1;
    request.amo     = amo;
    request.wr_data = mhn_amo_ref::operand_line(amo);
    request.wr_be   = mhn_amo_ref::operand_be(amo);
    return request;
  endfunction

  function mhn_io_req queue_atomic(amo_desc_t amo, line_addr_t line);
    mhn_io_req request;
    request = make_atomic(amo, line);
    directed.push_back(request);
    return request;
  endfunction


  function mhn_io_req queue_request(req_op_e opcode, line_addr_t line);
    mhn_io_req request;
    request = make_request(opcode, line);
    directed.push_back(request);
    return request;
  endfunction

  function void finish(mhn_io_req request);
    request.done       = 1'b1;
    request.done_cycle = mhn_log::cycle;
    by_txn.delete(request.txn);
    completed++;
  endfunction

  // One cycle of requester activity
  function void step();
    if (directed.size() != 0) begin
      if (by_txn.size() < 255) void'(issue_request(directed.pop_front()));
      return;
    end
    if (!random_on || requests_left <= 0 || pool.size() == 0) return;
    if (by_txn.size() >= cfg.io_outstanding) return;
    if ($urandom_range(9999, 0) >= issue_per_10k) return;
    begin
      int         pick;
      req_op_e    opcode;
      line_addr_t line;
      pick = $urandom_range(99, 0);
      line = pool[$urandom_range(pool.size()-1, 0)];
      if ($urandom_range(99, 0) < cfg.atomic_pct) begin
        void'(issue_request(make_atomic(mhn_amo_ref::random_desc(), line)));
        requests_left--;
        return;
      end
      if (cfg.stash_pct > 0 && cfg.chance(cfg.stash_pct)) begin
        req_op_e stash_ops[4];
        int      cores;
        stash_ops = '{REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH,
                      REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
        cores = cfg.cores_active < 1 ? 1 : (cfg.cores_active > NUM_CORES ? NUM_CORES :
                                                                          cfg.cores_active);
        void'(issue_stash(stash_ops[$urandom_range(3, 0)], line, $urandom_range(cores - 1, 0)));
        requests_left--;
        return;
      end
      if (pick < 40) opcode = REQ_READ_ONCE;
      else if (pick < 70) opcode = REQ_WRITE_UNIQUE_FULL;
      else opcode = REQ_WRITE_UNIQUE_PTL;
      void'(issue_request(make_request(opcode, line)));
      requests_left--;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Flits to the home
  // --------------------------------------------------------------------------

  function void send_write_data(mhn_io_req request);
    dat_flit_t flit;
    for (int beat = 0; beat < 2; beat++) begin
      flit         = '0;
      flit.tgt_id  = node_id_t'(HOME_NODE_BASE + request.slice);
      flit.src_id  = node_id_t'(id);
      flit.txn_id  = txn_id_t'(request.txn);
      flit.opcode  = DAT_NON_COPY_BACK_WR_DATA;
      flit.dbid    = dbid_t'(request.dbid);
      flit.resp    = ST_I;
      flit.data_id = beat[0];
      flit.be      = request.wr_be[beat*32+:32];
      // Bytes outside the enables carry junk, which memory must not take
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        flit.data[byte_index*8+:8] = request.wr_be[beat*32+byte_index] ?
            request.wr_data[beat*256+byte_index*8+:8] : 8'($urandom());
      end
      xbar.send_dat(flit);
    end
    request.data_sent = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  function void on_rsp(rsp_flit_t flit);
    mhn_io_req request;
    int        slice;
    slice = mhn_xbar::slice_of_node(flit.src_id);

    if (flit.opcode == RSP_CREDIT_GRANT) begin
      credit_grants++;
      if (slice < 0 || slice >= TB_SLICES) begin
        mhn_log::error($sformatf("io %0d: CreditGrant from node %0d", id, flit.src_id));
        return;
      end
      if (retry_queue[slice].size() != 0) resend(retry_queue[slice].pop_front());
      else credits[slice]++;
      return;
    end

    if (!by_txn.exists(flit.txn_id)) begin
      mhn_log::error(
          $sformatf(
          "io %0d: %s for txn %0d, which is not outstanding", id, flit.opcode.name(), flit.txn_id));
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
              "io %0d: RetryAck for credited %s txn %0d", id, request.opcode.name(), request.txn));
        end
        if (credits[request.slice] > 0) begin
          credits[request.slice]--;
          resend(request);
        end else begin
          retry_queue[request.slice].push_back(request);
        end
      end

      RSP_DBID: begin
        if (!(is_write(request.opcode) || request.atomic) || request.raw ||
            request.dbid >= 0) begin
          mhn_log::error($sformatf(
                         "io %0d: DBIDResp for %s txn %0d%s",
                         id,
                         request.opcode.name(),
                         request.txn,
                         request.dbid >= 0 ? " a second time" : ""
                         ));
          return;
        end
        request.dbid       = flit.dbid;
        request.dbid_cycle = mhn_log::cycle;
        send_write_data(request);
      end

      RSP_COMP: begin
        request.err = flit.err;
        if (flit.err != ERR_OK) error_responses++;
        if (request.raw || (flit.err == ERR_NDERR && request.dbid < 0)) begin
          finish(request);
          return;
        end
        if (op_is_stash_once(request.opcode)) begin
          if (flit.resp != ST_I || flit.err != ERR_OK) begin
            mhn_log::error($sformatf("io %0d: Comp %s err %s for %s txn %0d", id,
                                     flit.resp.name(), flit.err.name(), request.opcode.name(),
                                     request.txn));
          end
          finish(request);
          return;
        end
        if (!(is_write(request.opcode) || request.opcode == REQ_ATOMIC_STORE)) begin
          mhn_log::error($sformatf(
                         "io %0d: Comp for %s txn %0d", id, request.opcode.name(), request.txn));
          finish(request);
          return;
        end
        if (!request.data_sent) begin
          mhn_log::error(
              $sformatf(
              "io %0d: Comp for %s txn %0d before DBIDResp", id, request.opcode.name(), request.txn
              ));
        end else if (flit.dbid != request.dbid) begin
          mhn_log::error($sformatf(
                         "io %0d: Comp for txn %0d DBID %0d, DBIDResp gave %0d",
                         id,
                         request.txn,
                         flit.dbid,
                         request.dbid
                         ));
        end
        finish(request);
      end

      default:
      mhn_log::error($sformatf(
                     "io %0d: unexpected %s for txn %0d", id, flit.opcode.name(), flit.txn_id));
    endcase
  endfunction

  function void resend(mhn_io_req request);
    request.credited = 1'b1;
    send_request(request);
  endfunction

  function void on_dat(dat_flit_t flit);
    mhn_io_req request;
    if (flit.opcode != DAT_COMP_DATA) begin
      mhn_log::error($sformatf(
                     "io %0d: unexpected DAT %s from %0d", id, flit.opcode.name(), flit.src_id));
      return;
    end
    if (!by_txn.exists(flit.txn_id)) begin
      mhn_log::error($sformatf(
                     "io %0d: CompData from %0d for txn %0d, which is not outstanding",
                     id,
                     flit.src_id,
                     flit.txn_id
                     ));
      return;
    end
    request = by_txn[flit.txn_id];
    if (request.atomic && request.opcode != REQ_ATOMIC_STORE && !request.raw) begin
      on_atomic_data(request, flit);
      return;
    end
    if (request.opcode != REQ_READ_ONCE || request.raw) begin
      mhn_log::error($sformatf(
                     "io %0d: CompData for %s txn %0d", id, request.opcode.name(), request.txn));
      return;
    end
    if (!mhn_xbar::is_home(flit.src_id)) begin
      mhn_log::error(
          $sformatf(
          "io %0d: CompData for ReadOnce txn %0d from node %0d", id, request.txn, flit.src_id));
    end
    if (request.beats[flit.data_id]) begin
      mhn_log::error($sformatf("io %0d: beat %0d of txn %0d twice", id, flit.data_id, request.txn));
      return;
    end
    if (request.beats != 0 && flit.dbid != request.data_dbid) begin
      mhn_log::error($sformatf("io %0d: beats of txn %0d disagree on DBID", id, request.txn));
    end
    if (flit.resp != ST_I) begin
      mhn_log::error(
          $sformatf(
          "io %0d: CompData for ReadOnce txn %0d with Resp %s", id, request.txn, flit.resp.name()));
    end
    request.beats[flit.data_id]         = 1'b1;
    request.data[flit.data_id*256+:256] = flit.data;
    request.data_resp                   = flit.resp;
    request.data_dbid                   = flit.dbid;
    if (flit.err != ERR_OK) request.err = flit.err;
    if (request.beats != 2'b11) return;

    if (request.err == ERR_OK) sb.check_once(id, request.line, request.data, request.issue_cycle);
    else error_responses++;
    finish(request);
  endfunction

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  // Called when the home sends the final response, while the line is still
  // held, so the scoreboard value is the old line
  function void home_final(mhn_io_req request, resp_err_e err);
    line_data_t old_line;
    if (request.final_seen) return;
    request.final_seen   = 1'b1;
    old_line             = sb.latest(request.line);
    request.expected_old = mhn_amo_ref::extract(
        old_line, request.amo.offset, mhn_amo_ref::bytes_of(request.amo.size)
    );
    if (err == ERR_OK) begin
      sb.on_store(id, request.line, mhn_amo_ref::new_line(request.amo, old_line));
      atomics_done++;
    end else begin
      // A read error writes nothing and a write error leaves memory unknown
      sb.lost_lines[request.line] = 1'b1;
    end
  endfunction

  function void on_atomic_data(mhn_io_req request, dat_flit_t flit);
    bit [63:0] expected_be;
    if (!mhn_xbar::is_home(flit.src_id) || flit.resp != ST_I) begin
      mhn_log::error($sformatf(
                     "io %0d: CompData of %s txn %0d from node %0d with Resp %s",
                     id,
                     request.opcode.name(),
                     request.txn,
                     flit.src_id,
                     flit.resp.name()
                     ));
    end
    if (request.beats[flit.data_id]) begin
      mhn_log::error($sformatf("io %0d: beat %0d of txn %0d twice", id, flit.data_id, request.txn));
      return;
    end
    request.beats[flit.data_id]            = 1'b1;
    request.data[flit.data_id*256+:256]    = flit.data;
    request.data_be[flit.data_id*32+:32]   = flit.be;
    if (flit.err != ERR_OK) request.err = flit.err;
    if (request.beats != 2'b11) return;

    expected_be = mhn_amo_ref::result_be(request.amo);
    if (request.data_be != expected_be) begin
      mhn_log::error($sformatf(
                     "io %0d: %s txn %0d CompData BE %h, expected %h",
                     id,
                     mhn_amo_ref::str(
                         request.amo
                     ),
                     request.txn,
                     request.data_be,
                     expected_be
                     ));
    end
    request.old_value = mhn_amo_ref::extract(
        request.data, request.amo.offset, mhn_amo_ref::bytes_of(request.amo.size)
    );
    if (request.err == ERR_OK && request.old_value != request.expected_old) begin
      mhn_log::error($sformatf(
                     "io %0d: %s txn %0d on %s returned old value %h, expected %h",
                     id,
                     mhn_amo_ref::str(
                         request.amo
                     ),
                     request.txn,
                     mhn_addr::str(
                         request.line
                     ),
                     request.old_value,
                     request.expected_old
                     ));
    end
    if (request.err != ERR_OK) error_responses++;
    finish(request);
  endfunction

endclass
