// ============================================================================
// mhn_req_check.svh  Requester rule checker on the mesh
// ============================================================================

// Checks the requester rules on the flits that cores and I/O requesters send
// and receive. It keeps its own record of each transaction and reads nothing
// of the requester models, so a model that breaks a rule is caught here.
class mhn_req_check;

  typedef struct {
    int         core;
    int         txn;
    req_op_e    opcode;
    line_addr_t line;
    int         slice;
    bit         retried;
    bit         completed_by_home;
    int         dbid;
    int         beats;
    int         data_beats;
    int         stash_target;
    bit         stash;
    int         stash_dbid;
  } open_t;

  // Latest Comp of a stash request presented on a slice's RSP out, by line
  typedef struct {
    int core;
    int requester;
    bit offered;
  } stash_comp_t;

  open_t       open_by_txn[int];
  int          txn_by_line[bit                 [47:0]];
  int          granted            [  NUM_REQ]          [TB_SLICES];
  int          retried_count      [  NUM_REQ]          [TB_SLICES];
  int          snoops_open[bit                 [23:0]];
  bit          offline            [NUM_CORES];
  bit          dropped[bit         [47:0]];

  // Stash targets: offers delivered and not answered, lines a core may
  // hold, snooped lines, and cores that decline every offer (rule 15)
  int          offers_delivered[bit [23:0]];
  line_addr_t  offer_line[bit [23:0]];
  bit          holds[bit [47:0]];
  line_addr_t  snoop_line_of[bit [23:0]];
  snp_op_e     snoop_op_of[bit [23:0]];
  bit          quiesced           [NUM_CORES];

  // Slice side of stashing
  stash_comp_t last_stash_comp[bit [55:0]];
  bit          offer_open_at[bit [55:0]];
  bit [55:0]   offer_by_trk[int];
  int          accepted_at_slice[int];
  int unsigned stash_answers;

  int unsigned violations;
  int unsigned allowed_violations;
  int unsigned resends_checked;
  int unsigned snoops_answered;
  int unsigned io_transactions;

  static function bit [47:0] line_key(int core, line_addr_t line);
    return {core[5:0], line};
  endfunction

  static function bit [23:0] snoop_key(int core, int home, int txn);
    return {core[7:0], home[7:0], txn[7:0]};
  endfunction

  function void clear();
    open_by_txn.delete();
    txn_by_line.delete();
    snoops_open.delete();
    dropped.delete();
    offers_delivered.delete();
    offer_line.delete();
    holds.delete();
    snoop_line_of.delete();
    snoop_op_of.delete();
    foreach (quiesced[core]) quiesced[core] = 1'b0;
    last_stash_comp.delete();
    offer_open_at.delete();
    offer_by_trk.delete();
    accepted_at_slice.delete();
    foreach (granted[core, slice]) begin
      granted[core][slice]       = 0;
      retried_count[core][slice] = 0;
    end
    foreach (offline[core]) offline[core] = 1'b0;
  endfunction

  // A test that breaks a rule on purpose allows that many reports
  function void violation(string text);
    violations++;
    if (allowed_violations > 0) begin
      allowed_violations--;
      mhn_log::info({"requester rule, broken on purpose: ", text});
      return;
    end
    mhn_log::error({"requester rule: ", text});
  endfunction

  static function bit is_io(int node);
    return node >= NUM_CORES && node < NUM_REQ;
  endfunction

  function void close(int key);
    if (!open_by_txn.exists(key)) return;
    if (!is_io(open_by_txn[key].core)) begin
      txn_by_line.delete(line_key(open_by_txn[key].core, open_by_txn[key].line));
    end
    open_by_txn.delete(key);
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  function void on_req_sent(req_flit_t flit);
    int           key;
    bit    [47:0] by_line;
    int           slice;
    open_t        entry;
    if (flit.src_id >= NUM_REQ) return;
    key     = flit.src_id * 256 + flit.txn_id;
    by_line = line_key(flit.src_id, flit.addr[47:6]);
    slice   = flit.tgt_id - HOME_NODE_BASE;
    if (slice < 0 || slice >= TB_SLICES) return;
    if (!is_io(flit.src_id) && offline[flit.src_id]) begin
      violation($sformatf("offline core %0d sent a request", flit.src_id));
    end

    // Rule 10: a credited request is a resend that uses a granted credit
    if (flit.credited) begin
      if (!open_by_txn.exists(
              key
          ) || !open_by_txn[key].retried || open_by_txn[key].opcode != flit.opcode ||
              open_by_txn[key].line != flit.addr[47:6]) begin
        violation(
            $sformatf(
            "core %0d set credited on txn %0d, which was not retried", flit.src_id, flit.txn_id));
        return;
      end
      if (granted[flit.src_id][slice] <= 0) begin
        violation($sformatf(
                  "core %0d resent txn %0d with no granted credit", flit.src_id, flit.txn_id));
      end
      granted[flit.src_id][slice]--;
      retried_count[flit.src_id][slice]--;
      open_by_txn[key].retried = 1'b0;
      resends_checked++;
      return;
    end

    // Rule 7: a core that dropped its copy without an Evict holds I, and
    // its next request for the line is not a CleanUnique
    if (!is_io(flit.src_id) && dropped.exists(by_line)) begin
      if (flit.opcode == REQ_CLEAN_UNIQUE) begin
        violation($sformatf("core %0d sent CleanUnique for %s after dropping its copy",
                            flit.src_id, mhn_addr::str(flit.addr[47:6])));
      end
      dropped.delete(by_line);
    end

    // Rule 8: TxnIDs unique among open transactions
    if (open_by_txn.exists(key)) begin
      violation($sformatf("requester %0d reused txn %0d", flit.src_id, flit.txn_id));
      return;
    end

    // Rules 5 and 6: one request a line, none behind an Evict or WriteBackFull.
    // I/O requesters may have several requests to one line.
    if (!is_io(flit.src_id) && txn_by_line.exists(by_line)) begin
      open_t other;
      other = open_by_txn[txn_by_line[by_line]];
      violation($sformatf(
                "core %0d sent %s txn %0d for %s while its %s txn %0d is open%s",
                flit.src_id,
                flit.opcode.name(),
                flit.txn_id,
                mhn_addr::str(
                    flit.addr[47:6]
                ),
                other.stash ? "accepted stash" : other.opcode.name(),
                other.txn,
                other.retried ? " and retried" : ""
                ));
      return;
    end
    if (!is_io(flit.src_id) && flit.opcode inside {REQ_EVICT, REQ_WRITE_BACK_FULL}) begin
      holds.delete(by_line);
    end

    entry.core              = flit.src_id;
    entry.txn               = flit.txn_id;
    entry.opcode            = flit.opcode;
    entry.line              = flit.addr[47:6];
    entry.slice             = slice;
    entry.retried           = 1'b0;
    entry.completed_by_home = 1'b0;
    entry.dbid              = -1;
    entry.beats             = 0;
    entry.data_beats        = 0;
    entry.stash             = 1'b0;
    entry.stash_dbid        = -1;
    entry.stash_target      = is_stash_op(flit.opcode) ?
        int'(req_stash_tgt(flit.size, flit.amo_op)) : -1;
    open_by_txn[key]        = entry;
    if (is_io(flit.src_id)) io_transactions++;
    else txn_by_line[by_line] = key;
  endfunction

  // --------------------------------------------------------------------------
  // Flits reaching a core
  // --------------------------------------------------------------------------

  function void on_rsp_delivered(rsp_flit_t flit);
    int key;
    int slice;
    if (flit.tgt_id >= NUM_REQ) return;
    slice = flit.src_id - HOME_NODE_BASE;
    if (flit.opcode == RSP_CREDIT_GRANT) begin
      if (slice >= 0 && slice < TB_SLICES) granted[flit.tgt_id][slice]++;
      return;
    end
    key = flit.tgt_id * 256 + flit.txn_id;
    if (!open_by_txn.exists(key)) return;
    case (flit.opcode)
      RSP_RETRY_ACK: begin
        open_by_txn[key].retried = 1'b1;
        retried_count[flit.tgt_id][open_by_txn[key].slice]++;
        if (retried_count[flit.tgt_id][open_by_txn[key].slice] > 15) begin
          violation($sformatf(
                    "requester %0d has more than 15 retried requests at slice %0d",
                    flit.tgt_id,
                    open_by_txn[key].slice
                    ));
        end
      end
      RSP_COMP: begin
        if (flit.err == ERR_OK && open_by_txn[key].opcode inside {REQ_CLEAN_UNIQUE,
                                                                  REQ_MAKE_UNIQUE}) begin
          holds[line_key(flit.tgt_id, open_by_txn[key].line)] = 1'b1;
        end
        if (flit.err == ERR_NDERR || open_by_txn[key].opcode inside {REQ_EVICT, REQ_ATOMIC_STORE} ||
            op_is_stash_once(open_by_txn[key].opcode) || is_io(flit.tgt_id)) begin
          close(key);
        end else begin
          open_by_txn[key].completed_by_home = 1'b1;
        end
      end
      RSP_COMP_DBID: open_by_txn[key].dbid = flit.dbid;
      RSP_DBID: open_by_txn[key].dbid = flit.dbid;
      default: ;
    endcase
  endfunction

  function void on_dat_delivered(dat_flit_t flit);
    int key;
    if (flit.tgt_id >= NUM_REQ || flit.opcode != DAT_COMP_DATA) return;
    key = flit.tgt_id * 256 + flit.txn_id;
    if (!open_by_txn.exists(key)) return;
    open_by_txn[key].beats++;
    if (open_by_txn[key].stash) open_by_txn[key].stash_dbid = int'(flit.dbid);
    if (open_by_txn[key].beats == 2 && !is_io(flit.tgt_id) && flit.resp != ST_I &&
        flit.err == ERR_OK) begin
      holds[line_key(flit.tgt_id, open_by_txn[key].line)] = 1'b1;
    end
    if (open_by_txn[key].beats == 2) begin
      // A ReadOnce or atomic is over with its data, and no CompAck follows
      if (is_io(flit.tgt_id) || mhn_amo_ref::is_atomic(open_by_txn[key].opcode)) close(key);
      else open_by_txn[key].completed_by_home = 1'b1;
    end
  endfunction

  // A silent drop is the one rule input that the mesh does not show, so the
  // core model reports it
  function void on_silent_drop(int core, line_addr_t line);
    dropped[line_key(core, line)] = 1'b1;
    holds.delete(line_key(core, line));
  endfunction

  function void on_snp_delivered(snp_flit_t flit);
    bit [23:0] key;
    key = snoop_key(flit.tgt_id, flit.src_id, flit.txn_id);
    if (flit.opcode == SNP_STASH) begin
      if (offers_delivered.exists(key)) offers_delivered[key]++;
      else offers_delivered[key] = 1;
      offer_line[key] = flit.addr;
      return;
    end
    snoop_line_of[key] = flit.addr;
    snoop_op_of[key]   = flit.opcode;
    if (snoops_open.exists(key)) snoops_open[key]++;
    else snoops_open[key] = 1;
  endfunction

  // A snoop answer in I ends any copy of the line
  function void snoop_left_invalid(int core, int home, int txn, cstate_e resp);
    bit [23:0] key;
    key = snoop_key(core, home, txn);
    if (resp == ST_I && snoop_line_of.exists(key)) holds.delete(line_key(core, snoop_line_of[key]));
  endfunction

  // --------------------------------------------------------------------------
  // Flits a core sends to a home
  // --------------------------------------------------------------------------

  function void snoop_answered(int core, int home, int txn, string what);
    bit [23:0] key;
    key = snoop_key(core, home, txn);
    if (!snoops_open.exists(key) || snoops_open[key] == 0) begin
      violation($sformatf("core %0d sent %s for snoop txn %0d that it was not sent", core, what, txn
                ));
      return;
    end
    snoops_open[key]--;
    if (snoops_open[key] == 0) snoops_open.delete(key);
    snoops_answered++;
  endfunction

  // Rule 2 with the answers of section 7: SnpRespData only for SnpOnce and
  // SnpUnique, SnpRespDataFwded only for SnpSharedFwd
  function void data_answer_check(dat_flit_t flit);
    bit [23:0] key;
    bit        allowed;
    key = snoop_key(flit.src_id, flit.tgt_id, flit.txn_id);
    if (!snoop_op_of.exists(key)) return;
    if (flit.opcode == DAT_SNP_RESP_DATA_FWDED) allowed = snoop_op_of[key] == SNP_SHARED_FWD;
    else allowed = snoop_op_of[key] inside {SNP_ONCE, SNP_UNIQUE};
    if (!allowed) begin
      violation($sformatf("core %0d answered %s txn %0d of node %0d with %s", flit.src_id,
                          snoop_op_of[key].name(), flit.txn_id, flit.tgt_id, flit.opcode.name()));
    end
  endfunction

  function void on_rsp_sent(rsp_flit_t flit);
    int key;
    if (is_io(flit.src_id) && mhn_xbar_home(flit.tgt_id)) begin
      violation($sformatf("I/O requester %0d sent %s to a home", flit.src_id, flit.opcode.name()));
      return;
    end
    if (flit.src_id >= NUM_CORES || !mhn_xbar_home(flit.tgt_id)) return;
    case (flit.opcode)
      RSP_SNP_RESP, RSP_SNP_RESP_FWDED: begin
        snoop_answered(flit.src_id, flit.tgt_id, flit.txn_id, flit.opcode.name());
        snoop_left_invalid(flit.src_id, flit.tgt_id, flit.txn_id, flit.resp);
      end
      RSP_STASH_ACCEPT, RSP_STASH_DECLINE: stash_answer(flit);
      RSP_COMP_ACK: begin
        // Rule 3: CompAck after Comp or both CompData flits
        key = flit.src_id * 256 + flit.txn_id;
        if (!open_by_txn.exists(key) || !open_by_txn[key].completed_by_home) begin
          violation(
              $sformatf(
              "core %0d sent CompAck for txn %0d before its completion", flit.src_id, flit.txn_id));
        end else if (open_by_txn[key].stash) begin
          // Rule 14: the DBID of the stash's CompData
          if (int'(flit.dbid) != open_by_txn[key].stash_dbid) begin
            violation($sformatf("core %0d sent CompAck for stash txn %0d with DBID %0d, not %0d",
                                flit.src_id, flit.txn_id, flit.dbid, open_by_txn[key].stash_dbid));
          end
          close(key);
        end else if (!(open_by_txn[key].opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                        REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE})) begin
          violation($sformatf(
                    "core %0d sent CompAck for %s txn %0d",
                    flit.src_id,
                    open_by_txn[key].opcode.name(),
                    flit.txn_id
                    ));
        end else begin
          close(key);
        end
      end
      default: violation($sformatf("core %0d sent %s to a home", flit.src_id, flit.opcode.name()));
    endcase
  endfunction

  function void on_dat_sent(dat_flit_t flit);
    int key;
    if (is_io(flit.src_id) && mhn_xbar_home(flit.tgt_id)) begin
      io_data_sent(flit);
      return;
    end
    if (flit.src_id >= NUM_CORES || !mhn_xbar_home(flit.tgt_id)) return;
    if (flit.opcode == DAT_SNP_RESP_DATA || flit.opcode == DAT_SNP_RESP_DATA_FWDED) begin
      if (flit.data_id == 1'b0) begin
        data_answer_check(flit);
        snoop_answered(flit.src_id, flit.tgt_id, flit.txn_id, flit.opcode.name());
        snoop_left_invalid(flit.src_id, flit.tgt_id, flit.txn_id, flit.resp);
      end
      return;
    end
    if (flit.opcode == DAT_NON_COPY_BACK_WR_DATA) begin
      io_data_sent(flit);
      return;
    end
    if (flit.opcode != DAT_COPY_BACK_WR_DATA) begin
      violation($sformatf("core %0d sent DAT %s to a home", flit.src_id, flit.opcode.name()));
      return;
    end

    // Rule 4: CopyBackWrData after CompDBIDResp, with its DBID
    key = flit.src_id * 256 + flit.txn_id;
    if (!open_by_txn.exists(
            key
        ) || open_by_txn[key].opcode != REQ_WRITE_BACK_FULL || open_by_txn[key].dbid < 0) begin
      violation(
          $sformatf(
          "core %0d sent CopyBackWrData txn %0d without CompDBIDResp", flit.src_id, flit.txn_id));
      return;
    end
    if (open_by_txn[key].dbid != int'(flit.dbid)) begin
      violation($sformatf(
                "core %0d sent CopyBackWrData txn %0d with DBID %0d, not %0d",
                flit.src_id,
                flit.txn_id,
                flit.dbid,
                open_by_txn[key].dbid
                ));
    end
    open_by_txn[key].beats++;
    if (open_by_txn[key].beats == 2) close(key);
  endfunction

  // Rule 4 for I/O writes and atomics: NonCopyBackWrData after DBIDResp, with
  // its DBID, sent once as two flits
  function void io_data_sent(dat_flit_t flit);
    int key;
    key = flit.src_id * 256 + flit.txn_id;
    if (flit.opcode != DAT_NON_COPY_BACK_WR_DATA) begin
      violation($sformatf("I/O requester %0d sent DAT %s to a home", flit.src_id, flit.opcode.name()
                ));
      return;
    end
    if (!open_by_txn.exists(key) || open_by_txn[key].dbid < 0) begin
      violation($sformatf(
                "requester %0d sent NonCopyBackWrData txn %0d without DBIDResp",
                flit.src_id,
                flit.txn_id
                ));
      return;
    end
    if (open_by_txn[key].dbid != int'(flit.dbid)) begin
      violation($sformatf(
                "requester %0d sent NonCopyBackWrData txn %0d with DBID %0d, not %0d",
                flit.src_id,
                flit.txn_id,
                flit.dbid,
                open_by_txn[key].dbid
                ));
    end
    open_by_txn[key].data_beats++;
    if (open_by_txn[key].data_beats > 2) begin
      violation(
          $sformatf(
          "requester %0d sent write data of txn %0d more than once", flit.src_id, flit.txn_id));
    end
  endfunction

  static function bit mhn_xbar_home(int node);
    return node >= HOME_NODE_BASE && node < HOME_NODE_BASE + TB_SLICES;
  endfunction

  // Rules 2 and 12 at a quiet point: every snoop and offer was answered
  function void final_check();
    foreach (snoops_open[key]) begin
      violation($sformatf(
                "core %0d never answered snoop txn %0d of node %0d", key[23:16], key[7:0], key[15:8]
                ));
    end
    foreach (offers_delivered[key]) begin
      violation($sformatf("core %0d never answered the offer txn %0d of node %0d", key[23:16],
                          key[7:0], key[15:8]));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stash targets
  // --------------------------------------------------------------------------

  function void on_stash_quiesce(int core);
    quiesced[core] = 1'b1;
  endfunction

  function void on_stash_resume(int core);
    quiesced[core] = 1'b0;
  endfunction

  // Rules 12, 13 and 15 at the answer. An accept opens a transaction under
  // its TxnID, which holds the line until its CompAck.
  function void stash_answer(rsp_flit_t flit);
    bit         [23:0] key;
    bit         [47:0] by_line;
    line_addr_t        line;
    open_t             entry;
    int                core;
    int                accept_key;
    core = flit.src_id;
    key  = snoop_key(core, flit.tgt_id, flit.txn_id);
    if (!offers_delivered.exists(key)) begin
      violation($sformatf("core %0d sent %s for txn %0d of node %0d, which offered it nothing",
                          core, flit.opcode.name(), flit.txn_id, flit.tgt_id));
      return;
    end
    line = offer_line[key];
    offers_delivered[key]--;
    if (offers_delivered[key] == 0) offers_delivered.delete(key);
    stash_answers++;
    if (flit.err != ERR_OK || flit.resp != ST_I || flit.pass_dirty) begin
      violation($sformatf("core %0d sent %s for %s with Resp %s err %s PassDirty %0b", core,
                          flit.opcode.name(), mhn_addr::str(line), flit.resp.name(),
                          flit.err.name(), flit.pass_dirty));
    end
    if (flit.opcode == RSP_STASH_DECLINE) begin
      if (flit.dbid != 0) begin
        violation($sformatf("core %0d declined %s with DBID %0d", core, mhn_addr::str(line),
                            flit.dbid));
      end
      return;
    end

    by_line = line_key(core, line);
    if (offline[core] || quiesced[core]) begin
      violation($sformatf("core %0d accepted an offer of %s after it began to go offline", core,
                          mhn_addr::str(line)));
    end
    if (txn_by_line.exists(by_line)) begin
      violation($sformatf("core %0d accepted an offer of %s while its %s txn %0d is open", core,
                          mhn_addr::str(line), open_by_txn[txn_by_line[by_line]].stash ?
                          "accepted stash" : open_by_txn[txn_by_line[by_line]].opcode.name(),
                          open_by_txn[txn_by_line[by_line]].txn));
    end
    if (holds.exists(by_line)) begin
      violation($sformatf("core %0d accepted an offer of %s while it may hold the line", core,
                          mhn_addr::str(line)));
    end
    accept_key = core * 256 + int'(flit.dbid);
    if (open_by_txn.exists(accept_key)) begin
      violation($sformatf("core %0d accepted %s with TxnID %0d, which is open", core,
                          mhn_addr::str(line), flit.dbid));
      return;
    end
    entry.core              = core;
    entry.txn               = flit.dbid;
    entry.opcode            = REQ_READ_UNIQUE;
    entry.line              = line;
    entry.slice             = flit.tgt_id - HOME_NODE_BASE;
    entry.retried           = 1'b0;
    entry.completed_by_home = 1'b0;
    entry.dbid              = -1;
    entry.beats             = 0;
    entry.data_beats        = 0;
    entry.stash_target      = -1;
    entry.stash             = 1'b1;
    entry.stash_dbid        = -1;
    open_by_txn[accept_key] = entry;
    if (!txn_by_line.exists(by_line)) txn_by_line[by_line] = accept_key;
  endfunction

  // --------------------------------------------------------------------------
  // Slice side of stashing
  // --------------------------------------------------------------------------

  function void slice_violation(string text);
    violations++;
    mhn_log::error({"stash offer: ", text});
  endfunction

  static function bit [55:0] slice_line_key(int slice, line_addr_t line);
    return {8'(slice), 6'h0, line};
  endfunction

  static function bit [55:0] offer_key(int slice, int core, line_addr_t line);
    return {8'(slice), 6'(core), line};
  endfunction

  // A Comp of a stash request on RSP out, called in every cycle it is valid
  function void on_slice_rsp_out(int slice, rsp_flit_t flit);
    int          key;
    bit   [55:0] by_line;
    stash_comp_t comp;
    if (flit.opcode != RSP_COMP || flit.tgt_id >= NUM_REQ || flit.err == ERR_NDERR) return;
    key = flit.tgt_id * 256 + flit.txn_id;
    if (!open_by_txn.exists(key) || open_by_txn[key].stash_target < 0) return;
    by_line = slice_line_key(slice, open_by_txn[key].line);
    if (last_stash_comp.exists(by_line) && last_stash_comp[by_line].requester == key) return;
    comp.core                = open_by_txn[key].stash_target;
    comp.requester           = key;
    comp.offered             = 1'b0;
    last_stash_comp[by_line] = comp;
  endfunction

  // A SnpStash on SNP out, when first presented and when taken. The Comp of
  // its stash must be presented by the cycle in which the offer is.
  function void on_slice_snp(int slice, snp_flit_t flit, bit first, bit taken);
    bit [55:0] by_line;
    bit [55:0] key;
    if (flit.opcode != SNP_STASH) return;
    by_line = slice_line_key(slice, flit.addr);
    if (first && (!last_stash_comp.exists(by_line) || last_stash_comp[by_line].offered ||
                  last_stash_comp[by_line].core != int'(flit.tgt_id))) begin
      slice_violation($sformatf("slice %0d presented SnpStash to %0d for %s before the Comp of its stash",
                                slice, flit.tgt_id, mhn_addr::str(flit.addr)));
    end
    if (!taken) return;
    if (last_stash_comp.exists(by_line)) last_stash_comp[by_line].offered = 1'b1;
    key = offer_key(slice, flit.tgt_id, flit.addr);
    if (offer_open_at.exists(key)) begin
      slice_violation($sformatf("slice %0d sent a second open offer of %s to core %0d", slice,
                                mhn_addr::str(flit.addr), flit.tgt_id));
    end
    offer_open_at[key] = 1'b1;
    offer_by_trk[slice*256+flit.txn_id] = key;
  endfunction

  // Answers taken by the slice; an answer with an error or a snoop response
  // to the offer's tracker counts as a decline
  function void on_slice_rsp_in(int slice, rsp_flit_t flit);
    bit [55:0] key;
    int        by_trk;
    if (!(flit.opcode inside {RSP_STASH_ACCEPT, RSP_STASH_DECLINE, RSP_SNP_RESP,
                              RSP_SNP_RESP_FWDED})) begin
      return;
    end
    by_trk = slice * 256 + flit.txn_id;
    if (!offer_by_trk.exists(by_trk)) return;
    key = offer_by_trk[by_trk];
    offer_by_trk.delete(by_trk);
    offer_open_at.delete(key);
    if (flit.opcode == RSP_STASH_ACCEPT && flit.err == ERR_OK) begin
      accepted_at_slice[int'(key[47:42])*256+int'(flit.dbid)] = 0;
    end
  endfunction

  // CompData to a core under a TxnID that no request of the core holds must
  // follow an accept that the slice has taken. PassDirty goes only with UD
  // on such CompData.
  function void on_slice_dat_out(int slice, dat_flit_t flit);
    int key;
    if (flit.opcode != DAT_COMP_DATA || flit.tgt_id >= NUM_CORES) return;
    key = flit.tgt_id * 256 + flit.txn_id;
    if (accepted_at_slice.exists(key)) begin
      if (flit.pass_dirty && flit.resp != ST_UD) begin
        slice_violation($sformatf("slice %0d CompData to %0d txn %0d with PassDirty and Resp %s",
                                  slice, flit.tgt_id, flit.txn_id, flit.resp.name()));
      end
      accepted_at_slice[key]++;
      if (accepted_at_slice[key] == 2) accepted_at_slice.delete(key);
      return;
    end
    if (flit.pass_dirty) begin
      slice_violation($sformatf("slice %0d CompData to %0d txn %0d with PassDirty, not a stash",
                                slice, flit.tgt_id, flit.txn_id));
    end
    if (open_by_txn.exists(key) && open_by_txn[key].stash) begin
      slice_violation($sformatf("slice %0d CompData to %0d txn %0d before it took the accept",
                                slice, flit.tgt_id, flit.txn_id));
    end
  endfunction


endclass
