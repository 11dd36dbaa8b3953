// ============================================================================
// mhn_model.svh  Transaction-level reference model of the home node
// ============================================================================

// ----------------------------------------------------------------------------
// Directory entry of one line
// ----------------------------------------------------------------------------

class mhn_dir_entry;
  fmt_e        fmt;
  int          pointers[$];
  bit   [15:0] groups;

  function new();
    fmt = FMT_INV;
  endfunction

  function mhn_dir_entry copy();
    mhn_dir_entry other;
    other          = new();
    other.fmt      = fmt;
    other.pointers = pointers;
    other.groups   = groups;
    return other;
  endfunction

  function void set_inv();
    fmt = FMT_INV;
    pointers.delete();
    groups = '0;
  endfunction

  function void set_ex(int owner);
    fmt = FMT_EX;
    pointers.delete();
    pointers.push_back(owner);
    groups = '0;
  endfunction

  function bit lists(int core);
    if (fmt == FMT_COARSE || fmt == FMT_INV) return 1'b0;
    foreach (pointers[index]) if (pointers[index] == core) return 1'b1;
    return 1'b0;
  endfunction

  function bit covers(int core);
    if (fmt == FMT_COARSE) return groups[core/4];
    return lists(core);
  endfunction

  function bit is_shared();
    return fmt inside {FMT_SH1, FMT_SH2, FMT_SH3, FMT_COARSE};
  endfunction

  function int owner();
    return fmt == FMT_EX ? pointers[0] : -1;
  endfunction

  // Every core the entry may cover
  function void holders(ref int cores[$]);
    cores.delete();
    if (fmt == FMT_COARSE) begin
      for (int core = 0; core < NUM_CORES; core++) if (groups[core/4]) cores.push_back(core);
    end else if (fmt != FMT_INV) begin
      cores = pointers;
    end
  endfunction

  function void add_sharer(int core);
    if (covers(core)) return;
    case (fmt)
      FMT_INV: begin
        fmt = FMT_SH1;
        pointers.delete();
        pointers.push_back(core);
      end
      FMT_SH1: begin
        fmt = FMT_SH2;
        pointers.push_back(core);
      end
      FMT_SH2: begin
        fmt = FMT_SH3;
        pointers.push_back(core);
      end
      FMT_SH3: begin
        fmt    = FMT_COARSE;
        groups = '0;
        foreach (pointers[index]) groups[pointers[index]/4] = 1'b1;
        groups[core/4] = 1'b1;
        pointers.delete();
      end
      FMT_COARSE: groups[core/4] = 1'b1;
      default: mhn_log::error($sformatf("model: sharer added to format %s", fmt.name()));
    endcase
  endfunction

  function void remove(int core);
    int kept[$];
    if (!lists(core)) return;
    foreach (pointers[index]) if (pointers[index] != core) kept.push_back(pointers[index]);
    pointers = kept;
    case (kept.size())
      0: fmt = FMT_INV;
      1: fmt = (fmt == FMT_EX) ? FMT_INV : FMT_SH1;
      2: fmt = FMT_SH2;
      default: fmt = FMT_SH3;
    endcase
    if (fmt == FMT_INV) pointers.delete();
  endfunction

  function bit same_as(mhn_dir_entry other);
    int mine  [$];
    int theirs[$];
    if (fmt != other.fmt) return 1'b0;
    if (fmt == FMT_COARSE) return groups == other.groups;
    // Slot order is part of the entry
    mine   = pointers;
    theirs = other.pointers;
    return mine == theirs;
  endfunction

  function string str();
    string text;
    case (fmt)
      FMT_INV: return "INV";
      FMT_COARSE: return $sformatf("COARSE(%04h)", groups);
      default: begin
        text = (fmt == FMT_EX) ? "EX(" : $sformatf("SH%0d(", pointers.size());
        foreach (pointers[index]) begin
          if (index != 0) text = {text, ","};
          text = {text, $sformatf("%0d", pointers[index])};
        end
        return {text, ")"};
      end
    endcase
  endfunction
endclass

// ----------------------------------------------------------------------------
// Requests and lines as the model sees them
// ----------------------------------------------------------------------------

typedef enum int {
  FIRST_COMP_DATA,
  FIRST_COMP,
  FIRST_COMP_DBID,
  FIRST_FWD
} first_out_e;

typedef enum int {
  MR_QUEUED,
  MR_RETRIED,
  MR_SERVED,
  MR_ERROR_DUE,
  MR_ERROR_DONE
} model_status_e;

typedef struct {
  int      trk;
  snp_op_e opcode;
  int      target;
  int      seq;
} snoop_seen_t;

class mhn_model_req;
  int            slice;
  int            source;
  int            txn;
  req_op_e       opcode;
  line_addr_t    line;
  bit            credited;
  int unsigned   arrival;
  model_status_e status;
  int            trk;
  int            error_kind;

  // Expectation fixed at serialization
  mhn_dir_entry  prior;
  mhn_dir_entry  next;
  snp_op_e       snp_op;
  int            targets        [$];
  first_out_e    first;
  cstate_e       grant;
  int            owner;
  bit            owner_lost;

  // What the ports showed, checked in line order
  bit            checked;
  first_out_e    seen_first;
  snp_op_e       seen_snoop;
  int            seen_target;
  cstate_e       comp_resp;
  snoop_seen_t   snoops         [$];
  int            fwd_seq;
  cstate_e       beat_resp      [$];
  resp_err_e     beat_err       [$];
  int            beat_id        [$];
  int            beat_dbid      [$];
  int            beats_checked;

  // Served and not yet complete as seen at the ports, so the line is held
  bit            holding;
  bit            acked;
  int            wb_flits;

  // I/O writes: DBIDResp and the memory write behind the Comp
  int            write_dbid;
  int unsigned   bresps_at_dbid;
  int unsigned   writes_at_dbid;
  resp_err_e     comp_err;

  // I/O writes and atomics served when the next request of the line showed
  // its first response, before their own final response left
  bit            settled;
  bit            final_seen;

  // Atomics: the addressed bytes
  int            amo_offset;
  int            amo_size;

  // Stashing. A write stash is plain (0), went ahead (1) or either (2) as
  // far as the ports and the register history tell. An accepted offer adds
  // the read by the target (stash_of names the stash), and a write stash
  // that went ahead and ends without accept adds its second directory
  // operation (stash_clear).
  int            stash_target;
  int unsigned   seq;
  int            stash_mode;
  bit            offer_seen;
  bit            answered;
  bit            accepted;
  mhn_model_req  stash_of;
  bit            stash_fill;
  bit            stash_clear;

  function new();
    write_dbid   = -1;
    stash_target = -1;
    stash_mode   = 2;
  endfunction
endclass

class mhn_model_line;
  line_addr_t   line;
  mhn_dir_entry state;
  mhn_model_req queue       [$];
  snoop_seen_t  snoops      [$];
  int           binv_slot;
  mhn_dir_entry binv_prior;
  int unsigned  binv_cycle;
  mhn_model_req holders     [$];
  int           binv_targets[$];

  // Stash past its Comp whose offer has not been seen
  mhn_model_req stash_pending;

  function new(line_addr_t line);
    this.line = line;
    state     = new();
    binv_slot = -1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Home-node model
// ----------------------------------------------------------------------------

class mhn_model;

  mhn_model_line lines             [line_addr_t];
  mhn_model_req  by_key[int];
  bit            offline           [  TB_SLICES] [        NUM_CORES];
  int unsigned   offline_cycle     [  TB_SLICES] [        NUM_CORES];
  mhn_axi_mem    mems              [  TB_SLICES];

  // Snoops of each tracker that have no response at the slice yet, and the
  // snoops and answers of each tracker since reset
  int            snoops_open       [  TB_SLICES] [SNP_TXN_BINV_BASE];
  line_addr_t    snoop_line        [  TB_SLICES] [SNP_TXN_BINV_BASE];
  int            snoop_count       [  TB_SLICES] [SNP_TXN_BINV_BASE];
  int            answer_count      [  TB_SLICES] [SNP_TXN_BINV_BASE];

  // Open snoops that the slice takes data for (SnpOnce, SnpSharedFwd and
  // SnpUnique), by snoop TxnID of a tracker or slot, and the data flits of
  // each message by slice, source and TxnID
  int            data_snoops_open  [  TB_SLICES] [SNP_TXN_BINV_BASE + NUM_BINV];
  bit [1:0]      snoop_data_beats[int];

  // Back-invalidation slots: snoops without a response, their line, and the
  // number of back-invalidations seen at the ports
  int            binv_open         [  TB_SLICES] [         NUM_BINV];
  line_addr_t    binv_line         [  TB_SLICES] [         NUM_BINV];
  mhn_model_req  trk_holder        [  TB_SLICES] [SNP_TXN_BINV_BASE];
  int unsigned   binv_starts       [  TB_SLICES];
  line_addr_t    last_binv_line    [  TB_SLICES];
  line_addr_t    binv_history      [  TB_SLICES] [                $];
  int unsigned   binv_start_cycle  [  TB_SLICES] [                $];

  // Credits
  int            owed              [  TB_SLICES] [          NUM_REQ];
  int            granted           [  TB_SLICES] [          NUM_REQ];
  int unsigned   owed_since        [  TB_SLICES] [          NUM_REQ];
  int unsigned   last_grant        [  TB_SLICES] [          NUM_REQ];
  int unsigned   credits_full_until[  TB_SLICES] [          NUM_REQ];
  bit            ever_granted      [  TB_SLICES] [          NUM_REQ];

  // Statistics
  int unsigned   served;
  int unsigned   retried;
  int unsigned   field_errors;
  int unsigned   owner_lost;
  int unsigned   binv_snoops;
  int unsigned   unfair_grants;
  int unsigned   grants;
  int unsigned   flow_seen[string];
  int unsigned   io_writes_checked;
  int unsigned   atomics_checked;
  int unsigned   snoop_responses;
  int unsigned   offline_races;
  int unsigned   finals_overtaken;

  // Requests settled early, for the testbench to apply their data
  mhn_model_req  settled_finals[$];

  // CTRL.STASH_EN and the OFFLINE bits as the APB port wrote them, with the
  // cycle of the last change
  bit            reg_stash_en      [  TB_SLICES];
  int unsigned   reg_stash_en_cycle[  TB_SLICES];
  bit            reg_offline       [  TB_SLICES] [        NUM_CORES];
  int unsigned   reg_offline_cycle [  TB_SLICES] [        NUM_CORES];

  // Offers at the ports, by tracker, and their outcomes
  mhn_model_req  offers_open       [  TB_SLICES] [SNP_TXN_BINV_BASE];
  int unsigned   next_seq;
  int unsigned   stash_offers      [  TB_SLICES];
  int unsigned   stash_accepts     [  TB_SLICES];
  int unsigned   stash_declines    [  TB_SLICES];
  int unsigned   stash_error_answers[ TB_SLICES];
  int unsigned   stash_unsent      [  TB_SLICES];

  function void clear();
    lines.delete();
    by_key.delete();
    settled_finals.delete();
    snoop_data_beats.delete();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int source = 0; source < NUM_REQ; source++) begin
        owed[slice][source]               = 0;
        granted[slice][source]            = 0;
        ever_granted[slice][source]       = 1'b0;
        credits_full_until[slice][source] = 0;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        offline[slice][core]           = 1'b0;
        offline_cycle[slice][core]     = 0;
        reg_offline[slice][core]       = 1'b0;
        reg_offline_cycle[slice][core] = mhn_log::cycle;
      end
      for (int trk = 0; trk < SNP_TXN_BINV_BASE; trk++) begin
        snoops_open[slice][trk]      = 0;
        snoop_count[slice][trk]      = 0;
        answer_count[slice][trk]     = 0;
        trk_holder[slice][trk]       = null;
        offers_open[slice][trk]      = null;
      end
      reg_stash_en[slice]        = 1'b0;
      reg_stash_en_cycle[slice]  = mhn_log::cycle;
      stash_offers[slice]        = 0;
      stash_accepts[slice]       = 0;
      stash_declines[slice]      = 0;
      stash_error_answers[slice] = 0;
      stash_unsent[slice]        = 0;
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        binv_open[slice][slot]       = 0;
      end
      foreach (data_snoops_open[slice][txn]) data_snoops_open[slice][txn] = 0;
      strays[slice] = 0;
      binv_starts[slice] = 0;
      binv_history[slice].delete();
      binv_start_cycle[slice].delete();
    end
  endfunction

  function int binv_in_flight(int slice);
    int count;
    count = 0;
    for (int slot = 0; slot < NUM_BINV; slot++) if (binv_open[slice][slot] > 0) count++;
    return count;
  endfunction

  function new();
    clear();
  endfunction

  function mhn_model_line line_rec(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new(line);
    return lines[line];
  endfunction

  function mhn_dir_entry state_of(line_addr_t line);
    if (!lines.exists(line)) begin
      mhn_dir_entry empty;
      empty = new();
      return empty;
    end
    return lines[line].state;
  endfunction

  static function int key_of(int source, int txn);
    return source * 256 + txn;
  endfunction

  function mhn_model_req find(int source, int txn, string what);
    if (!by_key.exists(key_of(source, txn))) begin
      mhn_log::error($sformatf(
                     "model: %s for requester %0d txn %0d with no request", what, source, txn));
      return null;
    end
    return by_key[key_of(source, txn)];
  endfunction

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------

  // Checks in priority order; the value is the logged kind
  function int field_error(int slice, req_flit_t flit);
    int opcode;
    opcode = int'(flit.opcode);
    if ((opcode < int'(REQ_READ_SHARED) || opcode > int'(REQ_ATOMIC_COMPARE)) &&
        (opcode < int'(REQ_WRITE_UNIQUE_FULL_STASH) || opcode > int'(REQ_STASH_ONCE_SHARED))) begin
      return FIELD_OPCODE;
    end
    if (flit.src_id >= NUM_REQ) return FIELD_SOURCE;
    if (flit.src_id < NUM_CORES && ((opcode >= int'(REQ_READ_ONCE) &&
                                     opcode <= int'(REQ_WRITE_UNIQUE_PTL)) ||
                                    op_is_stash_write(flit.opcode))) begin
      return FIELD_CLASS;
    end
    if (flit.src_id >= NUM_CORES && opcode <= int'(REQ_WRITE_BACK_FULL)) return FIELD_CLASS;
    if (flit.src_id < NUM_CORES && offline[slice][flit.src_id]) return FIELD_OFFLINE;
    if (mhn_addr::slice_of(flit.addr) != slice) return FIELD_ADDRESS;
    if (mhn_amo_ref::is_atomic(flit.opcode) && !atomic_legal(flit)) return FIELD_ATOMIC;
    if (flit.credited && granted[slice][flit.src_id] <= 0) return FIELD_CREDIT;
    return -1;
  endfunction

  static function bit atomic_legal(req_flit_t flit);
    int bytes;
    if (flit.opcode == REQ_ATOMIC_COMPARE) begin
      if (flit.size < 1 || flit.size > 4) return 1'b0;
    end else if (flit.size > 3) begin
      return 1'b0;
    end
    bytes = 1 << flit.size;
    return (int'(flit.addr[5:0]) % bytes) == 0;
  endfunction

  function void on_req(int slice, req_flit_t flit);
    mhn_model_req request;
    int           key;
    request            = new();
    request.slice      = slice;
    request.source     = flit.src_id;
    request.txn        = flit.txn_id;
    request.opcode     = flit.opcode;
    request.line       = flit.addr[47:6];
    request.credited   = flit.credited;
    request.amo_offset = int'(flit.addr[5:0]);
    request.amo_size   = int'(flit.size);
    request.arrival    = mhn_log::cycle;
    request.trk        = -1;
    request.seq        = next_seq++;
    if (is_stash_op(flit.opcode)) request.stash_target = int'(req_stash_tgt(flit.size, flit.amo_op));
    request.error_kind = field_error(slice, flit);
    key                = key_of(request.source, request.txn);
    if (by_key.exists(key) && by_key[key].status inside {MR_QUEUED, MR_ERROR_DUE}) begin
      mhn_log::error(
          $sformatf(
          "model: requester %0d reused txn %0d while it was open", request.source, request.txn));
    end
    // A TxnID is reused only after the last message of its transaction was
    // sent, so a CompAck or write data still on the mesh has ended the hold
    if (by_key.exists(key)) release_line(by_key[key]);
    by_key[key] = request;
    if (request.error_kind >= 0) begin
      // A credited request refused by a field check gives its reservation back
      if (flit.credited && granted[slice][flit.src_id] > 0) use_credit(slice, flit.src_id);
      request.status = MR_ERROR_DUE;
      return;
    end
    if (flit.credited) use_credit(slice, flit.src_id);
    request.status = MR_QUEUED;
    line_rec(request.line).queue.push_back(request);
  endfunction

  // --------------------------------------------------------------------------
  // Flow table
  // --------------------------------------------------------------------------

  function void expect_flow(mhn_model_req request, mhn_dir_entry prior);
    int requester;
    int holders[$];
    requester      = request.source;
    request.prior  = prior.copy();
    request.next   = prior.copy();
    request.snp_op = SNP_NONE;
    request.grant  = ST_I;
    request.owner  = prior.owner();
    request.targets.delete();

    // The CompData of an accepted write stash, from the EX(t) of its lookup
    if (request.stash_fill) begin
      request.first = FIRST_COMP_DATA;
      request.grant = request.stash_of.opcode == REQ_WRITE_UNIQUE_FULL_STASH ? ST_UD : ST_UC;
      request.next.set_ex(requester);
      return;
    end

    case (request.opcode)
      REQ_READ_SHARED: begin
        if (prior.fmt == FMT_EX && request.owner != requester) begin
          request.first = FIRST_FWD;
          request.grant = ST_SC;
          request.next.fmt = FMT_SH1;
          request.next.add_sharer(requester);
          if (!offline[request.slice][request.owner]) begin
            request.snp_op = SNP_SHARED_FWD;
            request.targets.push_back(request.owner);
          end else begin
            request.first = FIRST_COMP_DATA;
          end
        end else if (prior.is_shared()) begin
          request.first = FIRST_COMP_DATA;
          request.grant = ST_SC;
          request.next.add_sharer(requester);
        end else begin
          request.first = FIRST_COMP_DATA;
          request.grant = ST_UC;
          request.next.set_ex(requester);
        end
      end

      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE: begin
        request.grant = ST_UC;
        request.next.set_ex(requester);
        if (request.opcode == REQ_CLEAN_UNIQUE && prior.lists(requester)) begin
          request.first = FIRST_COMP;
          if (prior.fmt != FMT_EX) begin
            request.snp_op = SNP_INVALIDATE;
            all_but(request, prior, requester);
          end
        end else if (prior.fmt == FMT_EX && request.owner != requester) begin
          request.first = FIRST_FWD;
          if (!offline[request.slice][request.owner]) begin
            request.snp_op = SNP_UNIQUE_FWD;
            request.targets.push_back(request.owner);
          end else begin
            request.first = FIRST_COMP_DATA;
          end
        end else if (prior.is_shared()) begin
          request.first  = FIRST_COMP_DATA;
          request.snp_op = SNP_INVALIDATE;
          all_but(request, prior, requester);
        end else begin
          request.first = FIRST_COMP_DATA;
        end
      end

      REQ_MAKE_UNIQUE: begin
        request.first = FIRST_COMP;
        request.grant = ST_UC;
        request.next.set_ex(requester);
        if (prior.fmt != FMT_INV) begin
          request.snp_op = SNP_INVALIDATE;
          all_but(request, prior, requester);
        end
      end

      REQ_EVICT: begin
        request.first = FIRST_COMP;
        request.next.remove(requester);
      end

      REQ_WRITE_BACK_FULL: begin
        request.first = FIRST_COMP_DBID;
        request.next.remove(requester);
      end

      REQ_READ_ONCE: begin
        request.first = FIRST_COMP_DATA;
        if (prior.fmt == FMT_EX && !offline[request.slice][request.owner]) begin
          request.snp_op = SNP_ONCE;
          request.targets.push_back(request.owner);
        end
      end

      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        request.first = FIRST_COMP;
        request.next.set_inv();
        if (prior.fmt == FMT_EX && request.opcode == REQ_WRITE_UNIQUE_PTL) begin
          request.snp_op = SNP_UNIQUE;
          all_but(request, prior, requester);
        end else if (prior.fmt != FMT_INV) begin
          request.snp_op = SNP_INVALIDATE;
          all_but(request, prior, requester);
        end
      end

      // No directory operation before the answer
      REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: request.first = FIRST_COMP;

      // The snoops of the plain write, t included; EX(t) when it went ahead
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH: begin
        request.first = FIRST_COMP;
        if (request.stash_mode == 0) request.next.set_inv();
        else request.next.set_ex(request.stash_target);
        if (prior.fmt == FMT_EX && request.opcode == REQ_WRITE_UNIQUE_PTL_STASH) begin
          request.snp_op = SNP_UNIQUE;
          all_but(request, prior, -1);
        end else if (prior.fmt != FMT_INV) begin
          request.snp_op = SNP_INVALIDATE;
          all_but(request, prior, -1);
        end
      end

      // Every copy goes, the requester's included
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        request.first = request.opcode == REQ_ATOMIC_STORE ? FIRST_COMP : FIRST_COMP_DATA;
        request.next.set_inv();
        if (prior.fmt == FMT_EX) begin
          request.snp_op = SNP_UNIQUE;
          all_but(request, prior, -1);
        end else if (prior.fmt != FMT_INV) begin
          request.snp_op = SNP_INVALIDATE;
          all_but(request, prior, -1);
        end
      end

      default: begin
        mhn_log::error($sformatf("model: no flow for %s", request.opcode.name()));
        request.first = FIRST_COMP;
      end
    endcase
    if (request.targets.size() == 0) request.snp_op = SNP_NONE;
  endfunction

  // A holder whose offline bit was written while the request was open may
  // have been read by the slice either way. The flow is then taken with that
  // bit flipped, if the flow as written does not match the ports; the
  // function flips the bits and tells whether there were any.
  function bit flip_moved(int slice, mhn_dir_entry prior, int unsigned since);
    int cores [$];
    bit moved;
    moved = 1'b0;
    prior.holders(cores);
    foreach (cores[index]) begin
      if (offline_cycle[slice][cores[index]] > since) begin
        offline[slice][cores[index]] = !offline[slice][cores[index]];
        moved = 1'b1;
      end
    end
    return moved;
  endfunction

  function bit flow_matches(mhn_model_req request);
    int observed[$];
    int expected[$];
    if (request.seen_first != request.first) return 1'b0;
    if (request.seen_first == FIRST_FWD) begin
      return request.seen_snoop == request.snp_op && request.seen_target == request.owner &&
          request.snoops.size() == 0;
    end
    foreach (request.snoops[index]) observed.push_back(request.snoops[index].target);
    expected = request.targets;
    expected.sort();
    observed.sort();
    return expected == observed;
  endfunction

  function void all_but(mhn_model_req request, mhn_dir_entry prior, int requester);
    int cores[$];
    prior.holders(cores);
    foreach (cores[index]) begin
      if (cores[index] != requester && !offline[request.slice][cores[index]]) begin
        request.targets.push_back(cores[index]);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Serialization
  // --------------------------------------------------------------------------

  // The first home output of a request fixes its tracker and claims the
  // snoops of that tracker. Its checks wait until every request ahead of it
  // on the line is known to be served or retried, because an Evict completes
  // when its Comp is queued, which can leave the port after the next
  // request's first message.
  function void resolve(mhn_model_req request, int trk, first_out_e seen, snp_op_e seen_snoop,
                        int seen_target);
    mhn_model_line record;
    snoop_seen_t   kept       [$];
    bit            once_taken;
    settle_ahead(request);
    record              = line_rec(request.line);
    once_taken          = 1'b0;

    // A later request of the line shows that the stash ahead has completed
    if (record.stash_pending != null && request.seq > record.stash_pending.seq &&
        request.stash_of != record.stash_pending) begin
      close_stash(record, record.stash_pending, 1'b0);
    end
    if (!request.offer_seen && (op_is_stash_once(request.opcode) ||
                                (op_is_stash_write(request.opcode) && request.stash_mode != 0))) begin
      record.stash_pending = request;
    end
    request.status      = MR_SERVED;
    request.trk         = trk;
    request.seen_first  = seen;
    request.seen_snoop  = seen_snoop;
    request.seen_target = seen_target;
    if (request.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE,
                               REQ_WRITE_BACK_FULL}) begin
      hold_line(record, request);
      if (trk >= 0 && trk < SNP_TXN_BINV_BASE) trk_holder[request.slice][trk] = request;
    end
    foreach (record.snoops[index]) begin
      if (owns_snoop(request, trk, record.snoops[index], once_taken)) begin
        request.snoops.push_back(record.snoops[index]);
        if (record.snoops[index].opcode == SNP_ONCE) once_taken = 1'b1;
      end else begin
        kept.push_back(record.snoops[index]);
      end
    end
    record.snoops = kept;
    advance(record);
  endfunction

  // Snoops of a line go to the request that the first home output names. A
  // CompAck entry's DBID names no tracker, but the entry is claimed only when
  // every snoop of the request is answered and the line is served in order,
  // so the line's snoops are its own. A ReadOnce's tracker is free before its
  // CompData leaves, so the next request of the line may reuse it first: a
  // ReadOnce owns one SnpOnce, and no other request owns a SnpOnce.
  static function bit owns_snoop(mhn_model_req request, int trk, snoop_seen_t snoop,
                                 bit once_taken);
    if (op_is_stash_once(request.opcode)) return 1'b0;
    if (request.opcode == REQ_READ_ONCE)
      return snoop.trk == trk && snoop.opcode == SNP_ONCE && !once_taken;
    if (snoop.opcode == SNP_ONCE) return 1'b0;
    return snoop.trk == trk || dbid_is_ack(dbid_t'(trk));
  endfunction

  // An I/O write or atomic completes when its final response is queued, so
  // the next request of its line can show a response, a forwarding snoop or
  // a DBIDResp first. By then every snoop of the earlier request has left
  // and been answered and its memory write has its BRESP, so it is served
  // here with the response its opcode gives, and that response is checked
  // against this expectation when it leaves.
  function void settle_ahead(mhn_model_req request);
    mhn_model_line record;
    mhn_model_req  earlier[$];
    bit            found;
    record = line_rec(request.line);
    found  = 1'b0;
    foreach (record.queue[index]) begin
      if (record.queue[index] == request) begin
        found = 1'b1;
        break;
      end
      if (record.queue[index].status == MR_QUEUED && takes_data(record.queue[index].opcode) &&
          record.queue[index].write_dbid >= 0) begin
        earlier.push_back(record.queue[index]);
      end
    end
    if (!found) return;
    foreach (earlier[index]) begin
      if (earlier[index].status == MR_QUEUED) settle(earlier[index]);
    end
  endfunction

  function void settle(mhn_model_req request);
    string name;
    name = $sformatf(
        "%s txn %0d from %0d on %s",
        request.opcode.name(),
        request.txn,
        request.source,
        mhn_addr::str(
            request.line
        )
    );
    finals_overtaken++;
    request.settled  = 1'b1;
    if (op_is_stash_write(request.opcode)) settle_stash(request, name);
    else request.comp_err = final_expectation(request.slice, request, name);
    mhn_log::debug($sformatf("model: %s served before its final response left", name));
    release_line(request);
    resolve(request, request.write_dbid,
            request.opcode inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE} ?
            FIRST_COMP_DATA : FIRST_COMP, SNP_NONE, -1);
    settled_finals.push_back(request);
  endfunction

  // A request holds its line from its first response until the ports show
  // its end: CompAck and every snoop answer in, both write data flits in, or
  // the Comp of an I/O write. The tracker may hold it a little longer, until
  // a memory write is entered.
  function void hold_line(mhn_model_line record, mhn_model_req request);
    request.holding = 1'b1;
    record.holders.push_back(request);
  endfunction

  function void release_line(mhn_model_req request);
    mhn_model_line record;
    mhn_model_req kept[$];
    if (!request.holding) return;
    request.holding = 1'b0;
    record          = line_rec(request.line);
    foreach (record.holders[index]) begin
      if (record.holders[index] != request) kept.push_back(record.holders[index]);
    end
    record.holders = kept;
  endfunction

  function void advance(mhn_model_line record);
    while (record.queue.size() != 0) begin
      mhn_model_req head;
      head = record.queue[0];
      if (head.status == MR_RETRIED) begin
        void'(record.queue.pop_front());
        continue;
      end
      if (head.status != MR_SERVED) break;
      void'(record.queue.pop_front());
      check(record, head);
    end
  endfunction

  function void check(mhn_model_line record, mhn_model_req request);
    int observed[$];
    int expected[$];
    if (request.stash_clear) begin
      // A purge may have cleared EX(t) already
      if (record.state.fmt == FMT_EX && record.state.owner() == request.source) begin
        record.state.set_inv();
      end
      request.checked = 1'b1;
      mhn_log::debug($sformatf("model: %s for %0d on %s ends without accept -> %s",
                               request.opcode.name(), request.source, mhn_addr::str(request.line),
                               record.state.str()));
      return;
    end
    if (request.stash_fill && !(record.state.fmt == FMT_EX &&
                                record.state.owner() == request.source)) begin
      mhn_log::error($sformatf("model: %s accepted by %0d finds %s on %s",
                               request.stash_of.opcode.name(), request.source, record.state.str(),
                               mhn_addr::str(request.line)));
    end
    expect_flow(request, record.state);
    if (!flow_matches(request) && flip_moved(request.slice, record.state, request.arrival)) begin
      expect_flow(request, record.state);
      void'(flip_moved(request.slice, record.state, request.arrival));
      if (!flow_matches(request)) expect_flow(request, record.state);
      else offline_races++;
    end
    request.checked = 1'b1;
    // A StashOnce neither waits for a back-invalidation nor ends one
    if (record.binv_slot >= 0 && !op_is_stash_once(request.opcode)) close_binv(record);
    served++;
    begin
      string combination;
      combination = $sformatf("%s%s@%s", request.stash_of != null ? "STASH_" : "",
                              request.opcode.name(), format_class(request.prior, request.source));
      if (flow_seen.exists(combination)) flow_seen[combination]++;
      else flow_seen[combination] = 1;
    end

    if (request.seen_first != request.first) begin
      mhn_log::error($sformatf(
                     "model: %s txn %0d from %0d on %s %s: expected %s first, saw %s",
                     request.opcode.name(),
                     request.txn,
                     request.source,
                     mhn_addr::str(
                         request.line
                     ),
                     request.prior.str(),
                     request.first.name(),
                     request.seen_first.name()
                     ));
    end
    if (request.seen_first == FIRST_FWD &&
        (request.seen_snoop != request.snp_op || request.seen_target != request.owner)) begin
      mhn_log::error($sformatf(
                     "model: %s txn %0d on %s: %s to %0d, expected %s to %0d",
                     request.opcode.name(),
                     request.txn,
                     request.prior.str(),
                     request.seen_snoop.name(),
                     request.seen_target,
                     request.snp_op.name(),
                     request.owner
                     ));
    end

    // Snoops of this tracker that left before the first response
    foreach (request.snoops[index]) begin
      observed.push_back(request.snoops[index].target);
      if (request.snoops[index].opcode != request.snp_op) begin
        mhn_log::error($sformatf(
                       "model: %s txn %0d on %s: %s to %0d, expected %s",
                       request.opcode.name(),
                       request.txn,
                       request.prior.str(),
                       request.snoops[index].opcode.name(),
                       request.snoops[index].target,
                       request.snp_op.name()
                       ));
      end
    end
    if (request.seen_first != FIRST_FWD) begin
      expected = request.targets;
      expected.sort();
      observed.sort();
      if (expected != observed) begin
        mhn_log::error($sformatf(
                       "model: %s txn %0d from %0d on %s %s: snooped %p, expected %p",
                       request.opcode.name(),
                       request.txn,
                       request.source,
                       mhn_addr::str(
                           request.line
                       ),
                       request.prior.str(),
                       observed,
                       expected
                       ));
      end
    end else if (observed.size() != 0) begin
      mhn_log::error($sformatf(
                     "model: %s txn %0d on %s: %0d snoops besides the forwarding one",
                     request.opcode.name(),
                     request.txn,
                     request.prior.str(),
                     observed.size()
                     ));
    end

    if (request.seen_first == FIRST_COMP && request.comp_resp != request.grant) begin
      mhn_log::error($sformatf(
                     "model: Comp for %s txn %0d grants %s, expected %s",
                     request.opcode.name(),
                     request.txn,
                     request.comp_resp.name(),
                     request.grant.name()
                     ));
    end
    check_home_data(request);
    record.state = request.next;
    mhn_log::debug($sformatf(
                   "model: %s from %0d on %s %s -> %s trk %0d",
                   request.opcode.name(),
                   request.source,
                   mhn_addr::str(
                       request.line
                   ),
                   request.prior.str(),
                   request.next.str(),
                   request.trk
                   ));
  endfunction

  // CompData flits of the slice, checked once the expectation is known
  function void check_home_data(mhn_model_req request);
    while (request.beats_checked < request.beat_resp.size()) begin
      int        beat;
      resp_err_e expected_err;
      beat = request.beats_checked;
      request.beats_checked++;
      if (request.first == FIRST_FWD && beat == 0) begin
        // The owner no longer held the line, so the data comes from memory
        request.owner_lost = 1'b1;
        owner_lost++;
      end else if (request.first != FIRST_COMP_DATA && request.first != FIRST_FWD) begin
        mhn_log::error($sformatf(
                       "model: CompData for %s txn %0d on %s",
                       request.opcode.name(),
                       request.txn,
                       request.prior.str()
                       ));
        continue;
      end
      if (beat >= 2) begin
        mhn_log::error($sformatf("model: CompData flit %0d for txn %0d", beat + 1, request.txn));
      end
      if (request.beat_dbid[beat] != request.trk) begin
        mhn_log::error($sformatf(
                       "model: CompData txn %0d DBID %0d, expected tracker %0d",
                       request.txn,
                       request.beat_dbid[beat],
                       request.trk
                       ));
      end
      // The final response of an atomic is checked against memory on arrival
      if (mhn_amo_ref::is_atomic(request.opcode)) continue;
      expected_err = ERR_OK;
      if (request.stash_fill && request.stash_of.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
        // Sent from the data buffer, with no memory read
      end else if (read_error.exists(request.line)) begin
        expected_err = read_error[request.line] == AXI_RESP_SLVERR ? ERR_DERR : ERR_NDERR;
      end
      if (read_beat_error.exists(request.line) &&
          !(request.stash_fill && request.stash_of.opcode == REQ_WRITE_UNIQUE_FULL_STASH)) begin
        expected_err = beat_error_expected(request, beat);
      end
      if (request.beat_err[beat] != expected_err) begin
        mhn_log::error($sformatf(
                       "model: CompData for %s txn %0d on %s err %s, expected %s",
                       request.opcode.name(),
                       request.txn,
                       mhn_addr::str(
                           request.line
                       ),
                       request.beat_err[beat].name(),
                       expected_err.name()
                       ));
      end
      if (request.beat_resp[beat] != request.grant) begin
        mhn_log::error($sformatf(
                       "model: CompData for %s txn %0d on %s grants %s, expected %s",
                       request.opcode.name(),
                       request.txn,
                       request.prior.str(),
                       request.beat_resp[beat].name(),
                       request.grant.name()
                       ));
      end
    end
  endfunction

  static function string format_class(mhn_dir_entry prior, int requester);
    case (prior.fmt)
      FMT_INV: return "INV";
      FMT_EX: return prior.owner() == requester ? "EX_SELF" : "EX_OTHER";
      FMT_COARSE: return prior.covers(requester) ? "COARSE_MARKED" : "COARSE";
      default:
      return prior.lists(requester) ? $sformatf("%s_LISTED", prior.fmt.name()) : prior.fmt.name();
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Home outputs
  // --------------------------------------------------------------------------

  function void on_snp(int slice, snp_flit_t flit);
    mhn_model_line record;
    line_addr_t    line;
    line = flit.addr;
    if (mhn_addr::slice_of_line(line) != slice) begin
      mhn_log::error(
          $sformatf("model: slice %0d snooped %s, which it does not own", slice, mhn_addr::str(line)
          ));
    end
    if (flit.tgt_id >= NUM_CORES) begin
      mhn_log::error($sformatf("model: snoop to node %0d", flit.tgt_id));
      return;
    end
    if (flit.opcode == SNP_STASH) begin
      on_offer(slice, flit);
      return;
    end
    if (offline[slice][flit.tgt_id]) begin
      mhn_log::error($sformatf("model: %s to offline core %0d", flit.opcode.name(), flit.tgt_id));
    end
    record = line_rec(line);

    if (flit.txn_id >= SNP_TXN_BINV_BASE) begin
      on_binv_snoop(slice, record, flit);
      return;
    end

    // A tracker is reused only after every response to its snoops is in
    if (snoops_open[slice][flit.txn_id] > 0 && snoop_line[slice][flit.txn_id] != line) begin
      mhn_log::error($sformatf(
                     "model: slice %0d tracker %0d snoops %s while %0d snoops of %s are unanswered",
                     slice,
                     flit.txn_id,
                     mhn_addr::str(
                         line
                     ),
                     snoops_open[slice][flit.txn_id],
                     mhn_addr::str(
                         snoop_line[slice][flit.txn_id]
                     )
                     ));
    end
    snoops_open[slice][flit.txn_id]++;
    snoop_count[slice][flit.txn_id]++;
    snoop_line[slice][flit.txn_id] = line;
    if (takes_snoop_data(flit.opcode)) data_snoops_open[slice][flit.txn_id]++;
    if (flit.opcode == SNP_SHARED_FWD || flit.opcode == SNP_UNIQUE_FWD) begin
      mhn_model_req request;
      request = find(flit.fwd_nid, flit.fwd_txn_id, flit.opcode.name());
      if (request == null) return;
      if (request.status != MR_QUEUED || request.line != line) begin
        mhn_log::error($sformatf(
                       "model: %s for requester %0d txn %0d in state %s",
                       flit.opcode.name(),
                       request.source,
                       request.txn,
                       request.status.name()
                       ));
        return;
      end
      request.fwd_seq = snoop_count[slice][flit.txn_id];
      resolve(request, flit.txn_id, FIRST_FWD, flit.opcode, flit.tgt_id);
      return;
    end
    begin
      snoop_seen_t seen;
      seen.trk    = flit.txn_id;
      seen.opcode = flit.opcode;
      seen.target = flit.tgt_id;
      seen.seq    = snoop_count[slice][flit.txn_id];
      record.snoops.push_back(seen);
    end
  endfunction

  // The first snoop of a slot on a line starts its back-invalidation, which
  // leaves the line INV for every request served after it
  function void on_binv_snoop(int slice, mhn_model_line record, snp_flit_t flit);
    int cores [$];
    int slot;
    bit found;
    binv_snoops++;
    slot = int'(flit.txn_id) - SNP_TXN_BINV_BASE;
    if (slot >= NUM_BINV) begin
      mhn_log::error($sformatf("model: slice %0d snoop TxnID %0d names no slot", slice, flit.txn_id
                     ));
      return;
    end
    if (binv_open[slice][slot] > 0 && binv_line[slice][slot] != record.line) begin
      mhn_log::error($sformatf(
                     "model: slice %0d slot %0d snoops %s while %0d snoops of %s are unanswered",
                     slice,
                     slot,
                     mhn_addr::str(
                         record.line
                     ),
                     binv_open[slice][slot],
                     mhn_addr::str(
                         binv_line[slice][slot]
                     )
                     ));
    end
    binv_open[slice][slot]++;
    binv_line[slice][slot] = record.line;
    if (takes_snoop_data(flit.opcode)) data_snoops_open[slice][flit.txn_id]++;
    if (record.binv_slot != int'(flit.txn_id)) begin
      if (record.binv_slot >= 0) close_binv(record);
      if (record.holders.size() != 0) begin
        mhn_log::error($sformatf(
                       "model: slice %0d slot %0d back-invalidates %s while requester %0d txn %0d %s holds it",
                       slice,
                       slot,
                       mhn_addr::str(
                           record.line
                       ),
                       record.holders[0].source,
                       record.holders[0].txn,
                       record.holders[0].opcode.name()
                       ));
      end
      record.binv_slot  = flit.txn_id;
      record.binv_prior = record.state.copy();
      record.binv_cycle = mhn_log::cycle;
      record.binv_targets.delete();
      record.state.set_inv();
      binv_starts[slice]++;
      last_binv_line[slice] = record.line;
      binv_history[slice].push_back(record.line);
      binv_start_cycle[slice].push_back(mhn_log::cycle);
      mhn_log::debug($sformatf(
                     "model: slice %0d slot %0d back-invalidates %s %s",
                     slice,
                     slot,
                     mhn_addr::str(
                         record.line
                     ),
                     record.binv_prior.str()
                     ));
    end
    if (record.binv_prior.fmt == FMT_INV) begin
      mhn_log::error(
          $sformatf(
          "model: back-invalidation of %s, which the model holds INV", mhn_addr::str(record.line)));
      return;
    end
    record.binv_prior.holders(cores);
    found = 1'b0;
    foreach (cores[index]) if (cores[index] == flit.tgt_id) found = 1'b1;
    if (!found) begin
      mhn_log::error($sformatf(
                     "model: back-invalidation snoop of %s to %0d outside %s",
                     mhn_addr::str(
                         record.line
                     ),
                     flit.tgt_id,
                     record.binv_prior.str()
                     ));
    end
    foreach (record.binv_targets[index]) begin
      if (record.binv_targets[index] == flit.tgt_id) begin
        mhn_log::error($sformatf(
                       "model: back-invalidation of %s snoops core %0d twice",
                       mhn_addr::str(
                           record.line
                       ),
                       flit.tgt_id
                       ));
      end
    end
    record.binv_targets.push_back(flit.tgt_id);
    if (flit.opcode != (record.binv_prior.fmt == FMT_EX ? SNP_UNIQUE : SNP_INVALIDATE)) begin
      mhn_log::error($sformatf(
                     "model: back-invalidation of %s %s uses %s",
                     mhn_addr::str(
                         record.line
                     ),
                     record.binv_prior.str(),
                     flit.opcode.name()
                     ));
    end
  endfunction

  // A back-invalidation is over once the line is served again or the test
  // ends; by then it must have snooped every online holder
  function void close_binv(mhn_model_line record);
    int cores   [$];
    int expected[$];
    int seen    [$];
    int slice;
    slice = mhn_addr::slice_of_line(record.line);
    record.binv_prior.holders(cores);
    foreach (cores[index]) if (!offline[slice][cores[index]]) expected.push_back(cores[index]);
    // A core whose offline bit moved during the back-invalidation may or may
    // not have been snooped
    foreach (record.binv_targets[index]) begin
      int target;
      target = record.binv_targets[index];
      if (offline_cycle[slice][target] <= record.binv_cycle) seen.push_back(target);
    end
    expected = expected.find(core) with (offline_cycle[slice][core] <= record.binv_cycle);
    expected.sort();
    seen.sort();
    if (expected != seen) begin
      mhn_log::error($sformatf(
                     "model: back-invalidation of %s %s snooped %p, expected %p",
                     mhn_addr::str(
                         record.line
                     ),
                     record.binv_prior.str(),
                     seen,
                     expected
                     ));
    end
    record.binv_slot = -1;
    record.binv_targets.delete();
  endfunction

  function void on_rsp_out(int slice, rsp_flit_t flit);
    mhn_model_req request;
    if (flit.pass_dirty) begin
      mhn_log::error($sformatf("model: %s to %0d with PassDirty", flit.opcode.name(), flit.tgt_id));
    end
    if (flit.opcode == RSP_CREDIT_GRANT) begin
      if (flit.tgt_id >= NUM_REQ) begin
        mhn_log::error($sformatf("model: CreditGrant to node %0d", flit.tgt_id));
        return;
      end
      if (flit.txn_id != 0 || flit.dbid != 0 || flit.resp != ST_I || flit.err != ERR_OK) begin
        mhn_log::error($sformatf("model: CreditGrant to %0d with fields %p", flit.tgt_id, flit));
      end
      on_grant(slice, flit.tgt_id);
      return;
    end
    request = find(flit.tgt_id, flit.txn_id, flit.opcode.name());
    if (request == null) return;

    // A RetryAck or refusal names no tracker; the Comp of an I/O write or atomic does
    if ((flit.opcode == RSP_RETRY_ACK || (flit.err == ERR_NDERR && !(takes_data(
            request.opcode
        ) && (request.status == MR_QUEUED || request.settled)))) &&
        (flit.dbid != 0 || flit.resp != ST_I)) begin
      mhn_log::error($sformatf(
                     "model: %s to %0d txn %0d with DBID %0d Resp %s",
                     flit.opcode.name(),
                     flit.tgt_id,
                     flit.txn_id,
                     flit.dbid,
                     flit.resp.name()
                     ));
    end

    if (flit.opcode == RSP_RETRY_ACK) begin
      if (request.status != MR_QUEUED) begin
        mhn_log::error($sformatf(
                       "model: RetryAck for requester %0d txn %0d in state %s",
                       request.source,
                       request.txn,
                       request.status.name()
                       ));
        return;
      end
      if (request.credited) begin
        mhn_log::error(
            $sformatf(
            "model: RetryAck for credited requester %0d txn %0d", request.source, request.txn));
      end
      request.status = MR_RETRIED;
      mhn_log::debug($sformatf(
                     "model: slice %0d RetryAck to %0d txn %0d", slice, request.source, request.txn
                     ));
      retried++;
      if (!(request.source < NUM_CORES && offline[slice][request.source])) begin
        if (owed[slice][request.source] <= 0) owed_since[slice][request.source] = mhn_log::cycle;
        owed[slice][request.source]++;
      end
      advance(line_rec(request.line));
      return;
    end

    if (request.status == MR_ERROR_DUE) begin
      if (flit.opcode != RSP_COMP || flit.err != ERR_NDERR) begin
        mhn_log::error($sformatf(
                       "model: requester %0d txn %0d failed a field check (%0d), got %s err %s",
                       request.source,
                       request.txn,
                       request.error_kind,
                       flit.opcode.name(),
                       flit.err.name()
                       ));
      end
      request.status = MR_ERROR_DONE;
      field_errors++;
      return;
    end
    if (request.settled && flit.opcode == RSP_COMP && !request.final_seen) begin
      final_comp(slice, request, flit);
      return;
    end
    if (request.status != MR_QUEUED) begin
      mhn_log::error($sformatf(
                     "model: %s to requester %0d txn %0d in state %s",
                     flit.opcode.name(),
                     request.source,
                     request.txn,
                     request.status.name()
                     ));
      return;
    end
    // The final Comp of an I/O write or atomic may name a reused tracker
    if (!(flit.opcode == RSP_COMP && takes_data(request.opcode))) begin
      check_tracker_free(slice, flit.dbid, request, flit.opcode.name());
    end
    if (flit.err != ERR_OK && !(flit.opcode == RSP_COMP && takes_data(request.opcode))) begin
      mhn_log::error($sformatf(
                     "model: %s txn %0d from %0d got err %s",
                     flit.opcode.name(),
                     request.txn,
                     request.source,
                     flit.err.name()
                     ));
    end
    case (flit.opcode)
      RSP_COMP: begin
        request.comp_resp = flit.resp;
        if (is_io_write(request.opcode)) begin
          check_io_comp(slice, request, flit);
          release_line(request);
        end else if (mhn_amo_ref::is_atomic(request.opcode)) begin
          check_atomic_final(slice, request, flit.dbid, flit.err, "Comp");
          release_line(request);
        end
        resolve(request, flit.dbid, FIRST_COMP, SNP_NONE, -1);
      end
      RSP_DBID: begin
        if (!takes_data(request.opcode) || request.write_dbid >= 0) begin
          mhn_log::error($sformatf(
                         "model: DBIDResp to requester %0d txn %0d %s%s",
                         request.source,
                         request.txn,
                         request.opcode.name(),
                         request.write_dbid >= 0 ? " a second time" : ""
                         ));
          return;
        end
        if (flit.resp != ST_I) begin
          mhn_log::error($sformatf("model: DBIDResp txn %0d Resp %s", request.txn, flit.resp.name()
                         ));
        end
        request.write_dbid     = flit.dbid;
        request.bresps_at_dbid = mems[slice].bresps_of(request.line);
        request.writes_at_dbid = mems[slice].writes_of(request.line);
        settle_ahead(request);
        hold_line(line_rec(request.line), request);
      end
      RSP_COMP_DBID: begin
        if (flit.resp != ST_I) begin
          mhn_log::error($sformatf(
                         "model: CompDBIDResp txn %0d Resp %s", request.txn, flit.resp.name()));
        end
        resolve(request, flit.dbid, FIRST_COMP_DBID, SNP_NONE, -1);
      end
      default:
      mhn_log::error(
          $sformatf(
          "model: %s to requester %0d txn %0d", flit.opcode.name(), request.source, request.txn));
    endcase
  endfunction

  // Memory read errors are expected on the listed lines only
  bit [1:0] read_error[line_addr_t];

  // Lines whose two R beats carry different RRESP ({second, first}). A flit
  // streamed from R carries its own beat's error and data that waited in the
  // buffer the worse of the two, so the first flit of a read fixes which of
  // the two its second flit must follow.
  bit [3:0] read_beat_error[line_addr_t];

  static function int severity(resp_err_e err);
    case (err)
      ERR_NDERR: return 2;
      ERR_DERR: return 1;
      default: return 0;
    endcase
  endfunction

  function resp_err_e beat_error_expected(mhn_model_req request, int beat);
    resp_err_e own;
    resp_err_e worse;
    resp_err_e first_own;
    own = map_resp(read_beat_error[request.line][request.beat_id[beat]*2+:2]);
    worse = map_resp(read_beat_error[request.line][1:0]);
    if (severity(map_resp(read_beat_error[request.line][3:2])) > severity(worse)) begin
      worse = map_resp(read_beat_error[request.line][3:2]);
    end
    if (beat == 0) return request.beat_err[0] == worse ? worse : own;
    first_own = map_resp(read_beat_error[request.line][request.beat_id[0]*2+:2]);
    if (request.beat_err[0] == first_own && first_own != worse) return own;
    if (request.beat_err[0] == worse && first_own != worse) return worse;
    // The first flit fits both readings, so either one is right here
    return request.beat_err[beat] == worse ? worse : own;
  endfunction

  function void on_dat_out(int slice, dat_flit_t flit);
    mhn_model_req request;
    if (flit.opcode != DAT_COMP_DATA || flit.tgt_id >= NUM_REQ) begin
      mhn_log::error($sformatf("model: DAT out %s to %0d", flit.opcode.name(), flit.tgt_id));
      return;
    end
    request = find(flit.tgt_id, flit.txn_id, "CompData");
    if (request == null) return;
    if ((flit.pass_dirty && !(request.stash_fill && flit.resp == ST_UD)) ||
        flit.be != expected_be(request, flit.data_id)) begin
      mhn_log::error($sformatf(
                     "model: CompData to %0d txn %0d PassDirty %0b BE %h",
                     flit.tgt_id,
                     flit.txn_id,
                     flit.pass_dirty,
                     flit.be
                     ));
    end
    if (!(request.status inside {MR_QUEUED, MR_SERVED})) begin
      mhn_log::error($sformatf(
                     "model: CompData to requester %0d txn %0d in state %s",
                     request.source,
                     request.txn,
                     request.status.name()
                     ));
      return;
    end
    // A ReadOnce or atomic tracker is free once its CompData is handed to the
    // data buffer, so its flits may name a tracker that already serves another line
    if (!(request.opcode == REQ_READ_ONCE || mhn_amo_ref::is_atomic(request.opcode))) begin
      check_tracker_free(slice, flit.dbid, request, "CompData");
    end
    request.beat_resp.push_back(flit.resp);
    request.beat_err.push_back(flit.err);
    request.beat_id.push_back(int'(flit.data_id));
    request.beat_dbid.push_back(flit.dbid);
    if (mhn_amo_ref::is_atomic(request.opcode)) begin
      check_atomic_final(slice, request, flit.dbid, flit.err, "CompData");
      if (request.beat_resp.size() == 2) begin
        request.final_seen = 1'b1;
        release_line(request);
      end
    end
    if (request.status == MR_QUEUED) resolve(request, flit.dbid, FIRST_COMP_DATA, SNP_NONE, -1);
    else if (request.checked) check_home_data(request);
    if (request.beat_resp.size() == 1 && !request.stash_fill &&
        request.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE}) begin
      check_snoops_answered(slice, request);
    end
  endfunction

  // A read's CompData from the slice follows the last answer to the snoops of
  // its tracker, the forwarding snoop of a read whose owner answered without
  // data included. A tracker that handed its CompAck over is free once its
  // CompData is queued and may snoop for the next request before the flit
  // leaves, so the answers are counted up to the read's own last snoop.
  function void check_snoops_answered(int slice, mhn_model_req request);
    snoop_seen_t own[$];
    own = request.snoops;
    if (request.seen_first == FIRST_FWD) begin
      snoop_seen_t forward;
      forward.trk = request.trk;
      forward.seq = request.fwd_seq;
      own.push_back(forward);
    end
    foreach (own[index]) begin
      int trk;
      trk = own[index].trk;
      if (trk < 0 || trk >= SNP_TXN_BINV_BASE || answer_count[slice][trk] >= own[index].seq) begin
        continue;
      end
      mhn_log::error($sformatf(
                     "model: CompData for %s txn %0d from %0d on %s left with %0d snoops of tracker %0d unanswered",
                     request.opcode.name(), request.txn, request.source,
                     mhn_addr::str(request.line), own[index].seq - answer_count[slice][trk], trk));
      break;
    end
  endfunction

  static function bit is_io_write(req_op_e opcode);
    return opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL_STASH,
                          REQ_WRITE_UNIQUE_PTL_STASH};
  endfunction

  static function bit takes_data(req_op_e opcode);
    return is_io_write(opcode) || mhn_amo_ref::is_atomic(opcode);
  endfunction

  static function resp_err_e map_resp(bit [1:0] resp);
    case (resp)
      AXI_RESP_SLVERR: return ERR_DERR;
      AXI_RESP_DECERR: return ERR_NDERR;
      default: return ERR_OK;
    endcase
  endfunction

  // A message naming tracker n for one line while n still waits for a snoop
  // response of another line means that n was reused early
  function void check_tracker_free(int slice, int trk, mhn_model_req request, string what);
    if (trk >= SNP_TXN_BINV_BASE) return;
    if (snoops_open[slice][trk] > 0 && snoop_line[slice][trk] != request.line) begin
      mhn_log::error($sformatf(
                     "model: slice %0d %s for %s from tracker %0d while %0d snoops of %s are unanswered",
                     slice,
                     what,
                     mhn_addr::str(
                         request.line
                     ),
                     trk,
                     snoops_open[slice][trk],
                     mhn_addr::str(
                         snoop_line[slice][trk]
                     )
                     ));
    end
  endfunction

  // What the final response of an I/O write or atomic follows and carries:
  // every snoop response of its tracker, and the BRESP of its write, whose
  // error it returns, or the read error of an atomic that wrote nothing. A
  // tracker that has been reused for another line has that line's snoops.
  function resp_err_e final_expectation(int slice, mhn_model_req request, string name);
    int trk;
    trk = request.write_dbid;
    if (trk < 0) begin
      mhn_log::error($sformatf("model: final response of %s before its DBIDResp", name));
      return ERR_OK;
    end
    if (trk < SNP_TXN_BINV_BASE && snoops_open[slice][trk] > 0 &&
        snoop_line[slice][trk] == request.line) begin
      mhn_log::error($sformatf("model: final response of %s while %0d snoop responses are missing",
                               name, snoops_open[slice][trk]));
    end
    if (mhn_amo_ref::is_atomic(request.opcode) && read_error.exists(request.line)) begin
      if (mems[slice].writes_of(request.line) != request.writes_at_dbid) begin
        mhn_log::error($sformatf("model: %s wrote memory after a read error", name));
      end
      return map_resp(read_error[request.line]);
    end
    if (mems[slice].bresps_of(request.line) <= request.bresps_at_dbid) begin
      mhn_log::error($sformatf("model: final response of %s before the BRESP of its write", name));
      return ERR_OK;
    end
    if (mems[slice].writes_of(request.line) != mems[slice].bresps_of(request.line)) begin
      mhn_log::error($sformatf(
                     "model: final response of %s with %0d writes of the line still without BRESP",
                     name,
                     mems[slice].writes_of(
                         request.line
                     ) - mems[slice].bresps_of(
                         request.line
                     )
                     ));
    end
    return map_resp(mems[slice].last_bresp[request.line]);
  endfunction

  // Comp of WriteUniqueFull or WriteUniquePtl, with the DBID of its DBIDResp
  function void check_io_comp(int slice, mhn_model_req request, rsp_flit_t flit);
    string name;
    name = $sformatf(
        "%s txn %0d from %0d on %s",
        request.opcode.name(),
        request.txn,
        request.source,
        mhn_addr::str(
            request.line
        )
    );
    io_writes_checked++;
    if (request.write_dbid < 0) begin
      mhn_log::error($sformatf("model: Comp of %s before its DBIDResp", name));
      return;
    end
    if (int'(flit.dbid) != request.write_dbid) begin
      mhn_log::error(
          $sformatf(
          "model: Comp of %s DBID %0d, DBIDResp gave %0d", name, flit.dbid, request.write_dbid));
    end
    if (op_is_stash_write(request.opcode)) begin
      check_stash_comp(slice, request, flit, name);
      return;
    end
    if (!request.settled) request.comp_err = final_expectation(slice, request, name);
    if (flit.err != request.comp_err) begin
      mhn_log::error(
          $sformatf(
          "model: Comp of %s err %s, expected %s", name, flit.err.name(), request.comp_err.name()
          ));
    end
  endfunction

  // The final Comp of a request settled early, when the next request of its
  // line showed a response first
  function void final_comp(int slice, mhn_model_req request, rsp_flit_t flit);
    request.final_seen = 1'b1;
    if (request.seen_first != FIRST_COMP || flit.resp != ST_I) begin
      mhn_log::error($sformatf(
                     "model: Comp %s for %s txn %0d from %0d, expected %s",
                     flit.resp.name(),
                     request.opcode.name(),
                     request.txn,
                     request.source,
                     request.seen_first.name()
                     ));
    end
    if (is_io_write(request.opcode)) check_io_comp(slice, request, flit);
    else check_atomic_final(slice, request, flit.dbid, flit.err, "Comp");
  endfunction

  // CompData of an atomic carries only the addressed bytes
  static function bit [BE_W-1:0] expected_be(mhn_model_req request, bit data_id);
    amo_desc_t amo;
    bit [63:0] be;
    if (!mhn_amo_ref::is_atomic(request.opcode)) return '1;
    amo.opcode = request.opcode;
    amo.size   = request.amo_size;
    amo.offset = request.amo_offset;
    be         = mhn_amo_ref::result_be(amo);
    return be[data_id*32+:32];
  endfunction

  // The final response of an atomic follows the BRESP of its memory write,
  // or carries the read error of an aborted atomic that wrote nothing
  function void check_atomic_final(int slice, mhn_model_req request, int dbid, resp_err_e err,
                                   string what);
    string name;
    bit    first_flit;
    name = $sformatf(
        "%s of %s txn %0d from %0d on %s",
        what,
        request.opcode.name(),
        request.txn,
        request.source,
        mhn_addr::str(
            request.line
        )
    );
    first_flit = what == "Comp" || request.beat_resp.size() == 1;
    if (first_flit) atomics_checked++;
    if (request.write_dbid < 0) begin
      mhn_log::error($sformatf("model: %s before its DBIDResp", name));
      return;
    end
    if (dbid != request.write_dbid) begin
      mhn_log::error(
          $sformatf("model: %s DBID %0d, DBIDResp gave %0d", name, dbid, request.write_dbid));
    end
    if (first_flit && !request.settled) begin
      request.comp_err = final_expectation(slice, request, name);
    end
    if (err != request.comp_err) begin
      mhn_log::error(
          $sformatf("model: %s err %s, expected %s", name, err.name(), request.comp_err.name()));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Snoop responses at the slice inputs
  // --------------------------------------------------------------------------

  // A test that sends snoop answers for no open snoop sets strays_expected,
  // and the slice must drop them as unexpected flits. Snoop data counts as
  // an answer only for a snoop that takes data. Data for any other snoop is
  // dropped, and that snoop stays open.
  bit          strays_expected;
  int unsigned strays           [TB_SLICES];

  static function bit takes_snoop_data(snp_op_e opcode);
    return opcode inside {SNP_ONCE, SNP_SHARED_FWD, SNP_UNIQUE};
  endfunction

  function void stray_answer(int slice, string text);
    if (strays_expected) begin
      strays[slice]++;
      return;
    end
    mhn_log::error(text);
  endfunction

  function void snoop_answered(int slice, int txn, string what, bit with_data = 1'b0);
    int open_left;
    if (with_data && txn < SNP_TXN_BINV_BASE + NUM_BINV) begin
      if (data_snoops_open[slice][txn] <= 0) begin
        stray_answer(slice, $sformatf(
                     "model: slice %0d got %s for snoop TxnID %0d, which has no snoop open that takes data",
                     slice, what, txn));
        return;
      end
      data_snoops_open[slice][txn]--;
    end
    if (txn >= SNP_TXN_BINV_BASE) begin
      int slot;
      slot = txn - SNP_TXN_BINV_BASE;
      if (slot >= NUM_BINV || binv_open[slice][slot] <= 0) begin
        stray_answer(slice, $sformatf(
                     "model: slice %0d got %s for snoop TxnID %0d, which has no snoop open",
                     slice, what, txn));
        return;
      end
      binv_open[slice][slot]--;
      open_left = binv_open[slice][slot];
      if (data_snoops_open[slice][txn] > open_left) data_snoops_open[slice][txn] = open_left;
      return;
    end
    snoop_responses++;
    if (snoops_open[slice][txn] <= 0) begin
      stray_answer(slice, $sformatf(
                   "model: slice %0d got %s for tracker %0d, which has no snoop open", slice,
                   what, txn));
      return;
    end
    snoops_open[slice][txn]--;
    answer_count[slice][txn]++;
    open_left = snoops_open[slice][txn];
    if (data_snoops_open[slice][txn] > open_left) data_snoops_open[slice][txn] = open_left;
    if (snoops_open[slice][txn] == 0 && trk_holder[slice][txn] != null &&
        trk_holder[slice][txn].acked) begin
      release_line(trk_holder[slice][txn]);
      trk_holder[slice][txn] = null;
    end
  endfunction

  function void on_rsp_in(int slice, rsp_flit_t flit);
    if (flit.opcode inside {RSP_STASH_ACCEPT, RSP_STASH_DECLINE}) begin
      on_answer(slice, flit);
      return;
    end
    // A snoop response naming a tracker whose offer is open counts as a decline
    if (flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} &&
        flit.txn_id < SNP_TXN_BINV_BASE && offers_open[slice][flit.txn_id] != null &&
        snoops_open[slice][flit.txn_id] == 0) begin
      stash_error_answers[slice]++;
      answer_offer(slice, flit.txn_id, 1'b0, 0);
      return;
    end
    if (flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
      snoop_answered(slice, flit.txn_id, flit.opcode.name());
    end
    // A read holds its line until its CompAck and every snoop answer are in
    if (flit.opcode == RSP_COMP_ACK && by_key.exists(key_of(flit.src_id, flit.txn_id))) begin
      mhn_model_req request;
      request       = by_key[key_of(flit.src_id, flit.txn_id)];
      request.acked = 1'b1;
      if (request.trk < 0 || request.trk >= SNP_TXN_BINV_BASE ||
          snoops_open[slice][request.trk] == 0) begin
        release_line(request);
      end
    end
  endfunction

  // A data response counts when both of its flits are in
  function void on_dat_in(int slice, dat_flit_t flit);
    int key;
    if (flit.opcode == DAT_COPY_BACK_WR_DATA && by_key.exists(
            key_of(flit.src_id, flit.txn_id)
        )) begin
      mhn_model_req request;
      request = by_key[key_of(flit.src_id, flit.txn_id)];
      request.wb_flits++;
      if (request.wb_flits == 2) release_line(request);
    end
    if (!(flit.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED})) return;
    key = (slice * 256 + int'(flit.src_id)) * 256 + int'(flit.txn_id);
    if (!snoop_data_beats.exists(key)) snoop_data_beats[key] = 2'b00;
    snoop_data_beats[key][flit.data_id] = 1'b1;
    if (snoop_data_beats[key] != 2'b11) return;
    snoop_data_beats.delete(key);
    snoop_answered(slice, flit.txn_id, flit.opcode.name(), 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  // Round-robin: a requester granted twice may not pass one that was owed
  // credits before its previous grant and got none since. Grants and
  // RetryAcks can wait in the RSP out queue, so a requester counts as passed
  // only when it was owed for GrantSlack cycles before that previous grant.
  localparam int GrantSlack = 64;

  // A requester that holds three unused granted credits is passed over, so
  // the time its third credit was last used bounds the fairness check
  function void use_credit(int slice, int source);
    if (granted[slice][source] >= 3) credits_full_until[slice][source] = mhn_log::cycle;
    granted[slice][source]--;
  endfunction

  function void on_grant(int slice, int target);
    // A CreditGrant may overtake the RetryAck that it answers. One that was
    // issued just before its core went offline is returned by the slice.
    grants++;
    mhn_log::debug($sformatf("model: slice %0d CreditGrant to %0d", slice, target));
    if (target < NUM_CORES && offline[slice][target]) return;
    owed[slice][target]--;
    if (ever_granted[slice][target]) begin
      for (int other = 0; other < NUM_REQ; other++) begin
        if (other != target && owed[slice][other] > 0 &&
            owed_since[slice][other] + GrantSlack < last_grant[slice][target] &&
            granted[slice][other] < 3 &&
            credits_full_until[slice][other] + GrantSlack < last_grant[slice][target] &&
            (!ever_granted[slice][other] ||
             last_grant[slice][other] < last_grant[slice][target])) begin
          unfair_grants++;
          mhn_log::error($sformatf(
                         "model: slice %0d granted %0d twice while %0d waited since %0d",
                         slice,
                         target,
                         other,
                         owed_since[slice][other]
                         ));
          break;
        end
      end
    end
    granted[slice][target]++;
    ever_granted[slice][target] = 1'b1;
    last_grant[slice][target]   = mhn_log::cycle;
    if (owed[slice][target] > 0) owed_since[slice][target] = mhn_log::cycle;
  endfunction

  function void set_offline(int slice, int core, bit value);
    offline[slice][core]       = value;
    offline_cycle[slice][core] = mhn_log::cycle;
    if (value) begin
      owed[slice][core]    = 0;
      granted[slice][core] = 0;
    end
  endfunction

  // A purge of core C turns EX(C) into INV and removes C from SH formats
  function void apply_purge(int slice, int core);
    foreach (lines[line]) begin
      if (mhn_addr::slice_of_line(line) == slice) begin
        if (lines[line].state.fmt != FMT_COARSE) lines[line].state.remove(core);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------

  function void final_check();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int trk = 0; trk < SNP_TXN_BINV_BASE; trk++) begin
        if (offers_open[slice][trk] != null) begin
          mhn_log::error($sformatf("model: slice %0d offer of tracker %0d for %s never answered",
                                   slice, trk, mhn_addr::str(offers_open[slice][trk].line)));
        end
      end
    end
    foreach (by_key[key]) begin
      if (by_key[key].status inside {MR_QUEUED, MR_ERROR_DUE}) begin
        mhn_log::error($sformatf(
                       "model: requester %0d txn %0d %s on %s never answered",
                       by_key[key].source,
                       by_key[key].txn,
                       by_key[key].opcode.name(),
                       mhn_addr::str(
                           by_key[key].line
                       )
                       ));
      end else if (by_key[key].settled && !by_key[key].final_seen) begin
        mhn_log::error($sformatf(
                       "model: requester %0d txn %0d %s on %s never got its final response",
                       by_key[key].source,
                       by_key[key].txn,
                       by_key[key].opcode.name(),
                       mhn_addr::str(
                           by_key[key].line
                       )
                       ));
      end else if (by_key[key].status == MR_SERVED && !by_key[key].checked) begin
        mhn_log::error($sformatf(
                       "model: requester %0d txn %0d %s on %s left unchecked",
                       by_key[key].source,
                       by_key[key].txn,
                       by_key[key].opcode.name(),
                       mhn_addr::str(
                           by_key[key].line
                       )
                       ));
      end
    end
    foreach (lines[line]) begin
      foreach (lines[line].snoops[index]) begin
        mhn_log::error($sformatf(
                       "model: snoop %s to %0d for %s by tracker %0d matches no request",
                       lines[line].snoops[index].opcode.name(),
                       lines[line].snoops[index].target,
                       mhn_addr::str(
                           line
                       ),
                       lines[line].snoops[index].trk
                       ));
      end
      lines[line].snoops.delete();
      if (lines[line].binv_slot >= 0) close_binv(lines[line]);
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (binv_open[slice][slot] != 0) begin
          mhn_log::error($sformatf(
                         "model: slice %0d slot %0d ends with %0d snoops of %s unanswered",
                         slice,
                         slot,
                         binv_open[slice][slot],
                         mhn_addr::str(
                             binv_line[slice][slot]
                         )
                         ));
        end
      end
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int source = 0; source < NUM_REQ; source++) begin
        if (source < NUM_CORES && offline[slice][source]) continue;
        if (owed[slice][source] != 0 || granted[slice][source] != 0) begin
          mhn_log::error($sformatf(
                         "model: slice %0d requester %0d ends owed %0d, granted unused %0d",
                         slice,
                         source,
                         owed[slice][source],
                         granted[slice][source]
                         ));
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stashing
  // --------------------------------------------------------------------------

  // APB writes as the slice takes them. A write is seen from the cycle after
  // its access phase, and a read in that cycle may see either value.
  function void on_reg_write(int slice, int addr, bit [31:0] data, bit [3:0] strobe);
    case (addr)
      'h008: begin
        if (strobe[0] && data[2] != reg_stash_en[slice]) begin
          reg_stash_en[slice]       = data[2];
          reg_stash_en_cycle[slice] = mhn_log::cycle;
        end
      end
      'h018, 'h01c: begin
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          int core;
          core = (addr == 'h01c ? 32 : 0) + bit_index;
          if (strobe[bit_index/8] && data[bit_index] != reg_offline[slice][core]) begin
            reg_offline[slice][core]       = data[bit_index];
            reg_offline_cycle[slice][core] = mhn_log::cycle;
          end
        end
      end
      default: ;
    endcase
  endfunction

  // STASH_EN clear or t offline over the whole life of the stash
  function bit stash_blocked(mhn_model_req stash);
    return (!reg_stash_en[stash.slice] && reg_stash_en_cycle[stash.slice] <= stash.arrival) ||
        (reg_offline[stash.slice][stash.stash_target] &&
         reg_offline_cycle[stash.slice][stash.stash_target] <= stash.arrival);
  endfunction

  // STASH_EN set and t online over the whole life of the stash
  function bit stash_free(mhn_model_req stash);
    return reg_stash_en[stash.slice] && reg_stash_en_cycle[stash.slice] <= stash.arrival &&
        !reg_offline[stash.slice][stash.stash_target] &&
        reg_offline_cycle[stash.slice][stash.stash_target] <= stash.arrival;
  endfunction

  static function string stash_name(mhn_model_req stash);
    return $sformatf("%s txn %0d from %0d for %0d on %s", stash.opcode.name(), stash.txn,
                     stash.source, stash.stash_target, mhn_addr::str(stash.line));
  endfunction

  // A write stash that went ahead sends Comp OK before its memory write has
  // a response. One that did not is the plain write, with its Comp after the
  // BRESP and the write error in it. Comp OK with a register change during
  // the stash fits both, and only an offer tells them apart.
  function void check_stash_comp(int slice, mhn_model_req request, rsp_flit_t flit, string name);
    int allowed;
    if (request.settled) begin
      if (flit.err != request.comp_err && !(request.stash_mode == 2 && mems[slice].last_bresp.exists(
              request.line
          ) && flit.err == map_resp(mems[slice].last_bresp[request.line]))) begin
        mhn_log::error($sformatf("model: Comp of %s err %s, expected %s", name, flit.err.name(),
                                 request.comp_err.name()));
      end
      return;
    end
    allowed = stash_blocked(request) ? 0 : (stash_free(request) ? 1 : 2);
    if (flit.err != ERR_OK || allowed == 0) begin
      if (allowed == 1) begin
        mhn_log::error($sformatf(
                       "model: Comp of %s err %s, but stashing was on and the target online over its whole life",
                       name, flit.err.name()));
      end
      if (request.offer_seen) begin
        mhn_log::error($sformatf("model: Comp of %s err %s after its offer", name,
                                 flit.err.name()));
      end
      request.stash_mode = 0;
      request.comp_err   = final_expectation(slice, request, name);
      if (flit.err != request.comp_err) begin
        mhn_log::error($sformatf("model: Comp of %s err %s, expected %s", name, flit.err.name(),
                                 request.comp_err.name()));
      end
      return;
    end
    request.stash_mode = request.offer_seen ? 1 : allowed;
    request.comp_err   = ERR_OK;
  endfunction

  // A write stash whose Comp still waits at the port when the next request
  // of its line shows a response. One that went ahead may get there too,
  // with its offer answered while its Comp was held.
  function void settle_stash(mhn_model_req request, string name);
    int allowed;
    allowed = stash_blocked(request) ? 0 : (stash_free(request) ? 1 : 2);
    if (request.offer_seen) allowed = 1;
    request.stash_mode = allowed;
    if (allowed == 0) request.comp_err = final_expectation(request.slice, request, name);
    else request.comp_err = ERR_OK;
  endfunction

  // The stash past its Comp on the line, or one whose Comp waits at the RSP
  // out port while its offer leaves; a write stash is known by its DBID
  function mhn_model_req offered_stash(mhn_model_line record, snp_flit_t flit);
    if (record.stash_pending != null && !record.stash_pending.offer_seen) return record.stash_pending;
    foreach (record.queue[index]) begin
      mhn_model_req candidate;
      candidate = record.queue[index];
      if (candidate.status == MR_QUEUED && is_stash_op(candidate.opcode) &&
          !candidate.offer_seen && candidate.stash_target == int'(flit.tgt_id) &&
          (!op_is_stash_write(candidate.opcode) || candidate.write_dbid == int'(flit.txn_id))) begin
        return candidate;
      end
    end
    return null;
  endfunction

  function void on_offer(int slice, snp_flit_t flit);
    mhn_model_line record;
    mhn_model_req  stash;
    record = line_rec(flit.addr);
    stash_offers[slice]++;
    if (flit.txn_id >= SNP_TXN_BINV_BASE || flit.fwd_nid != 0 || flit.fwd_txn_id != 0) begin
      mhn_log::error($sformatf("model: slice %0d SnpStash to %0d txn %0d FwdNID %0d FwdTxnID %0d",
                               slice, flit.tgt_id, flit.txn_id, flit.fwd_nid, flit.fwd_txn_id));
      return;
    end
    stash = offered_stash(record, flit);
    if (stash == null) begin
      mhn_log::error($sformatf("model: slice %0d SnpStash to %0d for %s with no stash waiting for it",
                               slice, flit.tgt_id, mhn_addr::str(flit.addr)));
      return;
    end
    if (int'(flit.tgt_id) != stash.stash_target) begin
      mhn_log::error($sformatf("model: SnpStash of %s went to %0d", stash_name(stash),
                               flit.tgt_id));
    end
    if (stash.status == MR_SERVED && stash.trk != int'(flit.txn_id)) begin
      mhn_log::error($sformatf("model: SnpStash of %s names tracker %0d, its Comp named %0d",
                               stash_name(stash), flit.txn_id, stash.trk));
    end
    if (stash_blocked(stash) || stash.stash_mode == 0) begin
      mhn_log::error($sformatf("model: SnpStash of %s, which %s", stash_name(stash),
                               stash.stash_mode == 0 ? "did not go ahead" :
                                                       "stashing or the target's bit forbade"));
    end
    if (offers_open[slice][flit.txn_id] != null) begin
      mhn_log::error($sformatf("model: slice %0d tracker %0d offers %s while its offer of %s is open",
                               slice, flit.txn_id, mhn_addr::str(flit.addr),
                               mhn_addr::str(offers_open[slice][flit.txn_id].line)));
    end
    stash.offer_seen = 1'b1;
    if (record.stash_pending == stash) record.stash_pending = null;
    offers_open[slice][flit.txn_id] = stash;
    mhn_log::debug($sformatf("model: slice %0d offers %s at tracker %0d", slice, stash_name(stash),
                             flit.txn_id));
  endfunction

  // An answer with an error, or a snoop response, counts as a decline
  function void on_answer(int slice, rsp_flit_t flit);
    if (flit.txn_id >= SNP_TXN_BINV_BASE || offers_open[slice][flit.txn_id] == null) begin
      if (strays_expected) begin
        strays[slice]++;
        return;
      end
      mhn_log::error($sformatf("model: slice %0d got %s for tracker %0d, which has no offer open",
                               slice, flit.opcode.name(), flit.txn_id));
      return;
    end
    if (flit.err != ERR_OK) stash_error_answers[slice]++;
    answer_offer(slice, flit.txn_id, flit.opcode == RSP_STASH_ACCEPT && flit.err == ERR_OK,
                 int'(flit.dbid));
  endfunction

  function void answer_offer(int slice, int trk, bit accept, int txn);
    mhn_model_req  stash;
    mhn_model_line record;
    stash                   = offers_open[slice][trk];
    offers_open[slice][trk] = null;
    record                  = line_rec(stash.line);
    stash.answered          = 1'b1;
    mhn_log::debug($sformatf("model: %s %s", stash_name(stash),
                             accept ? $sformatf("accepted as txn %0d", txn) : "declined"));
    if (accept) begin
      stash_accepts[slice]++;
      stash.accepted = 1'b1;
      open_stash_read(stash, txn);
    end else begin
      stash_declines[slice]++;
      close_stash(record, stash, 1'b1);
    end
  endfunction

  // From the accept the stash is a read by t under TxnID u, served next in
  // the line's order
  function void open_stash_read(mhn_model_req stash, int txn);
    mhn_model_req read;
    int           key;
    read            = new();
    read.slice      = stash.slice;
    read.source     = stash.stash_target;
    read.txn        = txn;
    read.opcode     = op_is_stash_once(stash.opcode) ? op_stash_plain(stash.opcode) :
                                                       REQ_READ_UNIQUE;
    read.line       = stash.line;
    read.arrival    = mhn_log::cycle;
    read.status     = MR_QUEUED;
    read.trk        = -1;
    read.error_kind = -1;
    read.seq        = stash.seq;
    read.stash_of   = stash;
    read.stash_fill = op_is_stash_write(stash.opcode);
    key             = key_of(read.source, txn);
    if (by_key.exists(key) && by_key[key].status inside {MR_QUEUED, MR_ERROR_DUE}) begin
      mhn_log::error($sformatf("model: core %0d accepted %s with TxnID %0d, which is open",
                               read.source, stash_name(stash), txn));
    end
    if (by_key.exists(key)) release_line(by_key[key]);
    by_key[key] = read;
    insert_after(line_rec(stash.line), stash, read);
  endfunction

  // A stash ends without accept: declined, or its offer was not sent. A
  // write stash that went ahead then clears EX(t) in its second operation.
  function void close_stash(mhn_model_line record, mhn_model_req stash, bit declined);
    if (record.stash_pending == stash) record.stash_pending = null;
    if (!declined) begin
      stash_unsent[stash.slice]++;
      mhn_log::debug($sformatf("model: %s sent no offer", stash_name(stash)));
    end
    if (op_is_stash_write(stash.opcode) && stash.stash_mode != 0) begin
      mhn_model_req clear_op;
      clear_op             = new();
      clear_op.slice       = stash.slice;
      clear_op.source      = stash.stash_target;
      clear_op.txn         = -1;
      clear_op.opcode      = stash.opcode;
      clear_op.line        = stash.line;
      clear_op.arrival     = mhn_log::cycle;
      clear_op.status      = MR_SERVED;
      clear_op.seq         = stash.seq;
      clear_op.stash_of    = stash;
      clear_op.stash_clear = 1'b1;
      insert_after(record, stash, clear_op);
      advance(record);
    end
  endfunction

  // Right behind the stash, or at the head once the stash has been checked
  function void insert_after(mhn_model_line record, mhn_model_req stash, mhn_model_req item);
    foreach (record.queue[index]) begin
      if (record.queue[index] == stash) begin
        record.queue.insert(index + 1, item);
        return;
      end
    end
    record.queue.push_front(item);
  endfunction

  // At a quiet point every stash has completed, so one whose offer was not
  // seen sent none
  function void settle_stashes();
    foreach (lines[line]) begin
      if (lines[line].stash_pending != null) close_stash(lines[line], lines[line].stash_pending, 1'b0);
    end
  endfunction

endclass
