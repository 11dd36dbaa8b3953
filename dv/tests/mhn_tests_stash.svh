// ============================================================================
// mhn_tests_stash.svh  Home-side stashing at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// Port log of the stash tests
// ----------------------------------------------------------------------------

typedef struct {
  int unsigned cycle;
  int          slice;
  int          target;
  int          txn;
  snp_op_e     opcode;
  line_addr_t  line;
  int          fwd_nid;
  int          fwd_txn;
} port_snoop_t;

typedef struct {
  int unsigned cycle;
  int          slice;
  int          source;
  int          txn;
  rsp_op_e     opcode;
  int          dbid;
  resp_err_e   err;
  bit          to_offer;
} port_answer_t;

typedef struct {
  int unsigned cycle;
  int          slice;
  int          target;
  int          txn;
  int          dbid;
  cstate_e     resp;
  bit          pass_dirty;
  resp_err_e   first_err;
  resp_err_e   second_err;
  bit [1:0]    beats;
  bit          agree;
} port_data_t;

typedef struct {
  int unsigned cycle;
  int          slice;
  int          target;
  int          txn;
  rsp_op_e     opcode;
  cstate_e     resp;
  resp_err_e   err;
  int          dbid;
} port_rsp_t;

typedef struct {
  int unsigned cycle;
  int          source;
  int          txn;
  req_op_e     opcode;
  line_addr_t  line;
  int          target;
} port_req_t;

// Records every snoop, stash answer, home CompData, RSP out flit, CompAck,
// request and memory access of both slices, and counts the offers and their
// answers as the registers should
class mhn_stash_monitor;

  mhn_env       env;

  port_snoop_t  snoops    [        $];
  port_answer_t answers   [        $];
  port_data_t   data      [        $];
  port_rsp_t    responses [        $];
  port_answer_t acks      [        $];
  port_req_t    requests  [TB_SLICES]      [          $];
  int           data_open [TB_SLICES][int];

  int unsigned  aw_cycles [TB_SLICES]      [line_addr_t] [$];
  int unsigned  b_cycles  [TB_SLICES]      [line_addr_t] [$];
  int unsigned  ar_cycles [TB_SLICES]      [line_addr_t] [$];
  line_addr_t   id_lines  [TB_SLICES]      [         64] [$];

  bit           offer_open[TB_SLICES][int];
  int unsigned  offers    [TB_SLICES];
  int unsigned  accepts   [TB_SLICES];
  int unsigned  declines  [TB_SLICES];
  int unsigned  unexpected[TB_SLICES];

  function new(mhn_env env);
    this.env = env;
  endfunction

  function void start();
    fork
      run();
    join_none
  endfunction

  task run();
    forever begin
      @(posedge env.vifs[0].clk);
      if (env.in_reset) begin
        clear();
        continue;
      end
      for (int slice = 0; slice < TB_SLICES; slice++) sample (slice);
    end
  endtask

  // Reset drops every offer and the counters restart from zero
  function void clear();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      offer_open[slice].delete();
      data_open[slice].delete();
      for (int id = 0; id < 64; id++) id_lines[slice][id].delete();
      offers[slice]     = 0;
      accepts[slice]    = 0;
      declines[slice]   = 0;
      unexpected[slice] = 0;
    end
  endfunction

  function void sample (int slice);
    virtual mhn_port_if vif;
    vif = env.vifs[slice];

    // Outputs
    if (vif.snp_valid && vif.snp_ready) begin
      port_snoop_t snoop;
      snoop.cycle   = mhn_log::cycle;
      snoop.slice   = slice;
      snoop.target  = int'(vif.snp_flit.tgt_id);
      snoop.txn     = int'(vif.snp_flit.txn_id);
      snoop.opcode  = vif.snp_flit.opcode;
      snoop.line    = vif.snp_flit.addr;
      snoop.fwd_nid = int'(vif.snp_flit.fwd_nid);
      snoop.fwd_txn = int'(vif.snp_flit.fwd_txn_id);
      snoops.push_back(snoop);
      if (snoop.opcode == SNP_STASH) begin
        offer_open[slice][snoop.txn] = 1'b1;
        offers[slice]++;
      end
    end
    if (vif.rsp_out_valid && vif.rsp_out_ready) begin
      port_rsp_t response;
      response.cycle  = mhn_log::cycle;
      response.slice  = slice;
      response.target = int'(vif.rsp_out_flit.tgt_id);
      response.txn    = int'(vif.rsp_out_flit.txn_id);
      response.opcode = vif.rsp_out_flit.opcode;
      response.resp   = vif.rsp_out_flit.resp;
      response.err    = vif.rsp_out_flit.err;
      response.dbid   = int'(vif.rsp_out_flit.dbid);
      responses.push_back(response);
    end
    if (vif.dat_out_valid && vif.dat_out_ready && vif.dat_out_flit.opcode == DAT_COMP_DATA) begin
      dat_flit_t flit;
      int        key;
      int        index;
      flit = vif.dat_out_flit;
      key  = int'(flit.tgt_id) * 256 + int'(flit.txn_id);
      if (!data_open[slice].exists(key)) begin
        port_data_t record;
        record.cycle      = mhn_log::cycle;
        record.slice      = slice;
        record.target     = int'(flit.tgt_id);
        record.txn        = int'(flit.txn_id);
        record.dbid       = int'(flit.dbid);
        record.resp       = flit.resp;
        record.pass_dirty = flit.pass_dirty;
        record.first_err  = ERR_OK;
        record.second_err = ERR_OK;
        record.beats      = 2'b00;
        record.agree      = 1'b1;
        data.push_back(record);
        data_open[slice][key] = data.size() - 1;
      end
      index = data_open[slice][key];
      if (data[index].dbid != int'(flit.dbid) || data[index].resp != flit.resp ||
          data[index].pass_dirty != flit.pass_dirty) begin
        data[index].agree = 1'b0;
      end
      if (flit.data_id) data[index].second_err = flit.err;
      else data[index].first_err = flit.err;
      data[index].beats[flit.data_id] = 1'b1;
      if (data[index].beats == 2'b11) data_open[slice].delete(key);
    end
    if (vif.arvalid && vif.arready) begin
      ar_cycles[slice][line_addr_t'(vif.araddr[47:6])].push_back(mhn_log::cycle);
    end
    if (vif.awvalid && vif.awready) begin
      line_addr_t line;
      line = vif.awaddr[47:6];
      aw_cycles[slice][line].push_back(mhn_log::cycle);
      id_lines[slice][int'(vif.awid)].push_back(line);
    end
    if (vif.bvalid && vif.bready && id_lines[slice][int'(vif.bid)].size() != 0) begin
      line_addr_t line;
      line = id_lines[slice][int'(vif.bid)].pop_front();
      b_cycles[slice][line].push_back(mhn_log::cycle);
    end

    // Inputs
    if (vif.req_valid && vif.req_ready) begin
      port_req_t request;
      request.cycle  = mhn_log::cycle;
      request.source = int'(vif.req_flit.src_id);
      request.txn    = int'(vif.req_flit.txn_id);
      request.opcode = vif.req_flit.opcode;
      request.line   = vif.req_flit.addr[47:6];
      request.target = int'(req_stash_tgt(vif.req_flit.size, vif.req_flit.amo_op));
      requests[slice].push_back(request);
    end
    if (vif.rsp_in_valid && vif.rsp_in_ready) begin
      rsp_flit_t    flit;
      port_answer_t answer;
      flit            = vif.rsp_in_flit;
      answer.cycle    = mhn_log::cycle;
      answer.slice    = slice;
      answer.source   = int'(flit.src_id);
      answer.txn      = int'(flit.txn_id);
      answer.opcode   = flit.opcode;
      answer.dbid     = int'(flit.dbid);
      answer.err      = flit.err;
      answer.to_offer = offer_open[slice].exists(answer.txn);
      if (flit.opcode == RSP_COMP_ACK) acks.push_back(answer);
      if (flit.opcode inside {RSP_STASH_ACCEPT, RSP_STASH_DECLINE} ||
          (answer.to_offer && flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED})) begin
        answers.push_back(answer);
        if (!answer.to_offer) begin
          unexpected[slice]++;
        end else begin
          offer_open[slice].delete(answer.txn);
          if (flit.opcode == RSP_STASH_ACCEPT && flit.err == ERR_OK) accepts[slice]++;
          else declines[slice]++;
          if ((flit.opcode != RSP_STASH_ACCEPT && flit.opcode != RSP_STASH_DECLINE) ||
              flit.err != ERR_OK) begin
            unexpected[slice]++;
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------

  function void offers_of(line_addr_t line, ref port_snoop_t found[$]);
    found.delete();
    foreach (snoops[index]) begin
      if (snoops[index].opcode == SNP_STASH && snoops[index].line == line) begin
        found.push_back(snoops[index]);
      end
    end
  endfunction

  function void snoops_of(line_addr_t line, int target, ref port_snoop_t found[$]);
    found.delete();
    foreach (snoops[index]) begin
      if (snoops[index].line == line && snoops[index].opcode != SNP_STASH &&
          (target < 0 || snoops[index].target == target)) begin
        found.push_back(snoops[index]);
      end
    end
  endfunction

  function int open_offers();
    int count;
    count = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) count += offer_open[slice].size();
    return count;
  endfunction

  function bit answer_of(port_snoop_t offer, output port_answer_t found);
    foreach (answers[index]) begin
      if (answers[index].slice == offer.slice && answers[index].txn == offer.txn &&
          answers[index].cycle > offer.cycle && answers[index].to_offer) begin
        found = answers[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit data_of(int slice, int target, int txn, int unsigned after,
                       output port_data_t found);
    foreach (data[index]) begin
      if (data[index].slice == slice && data[index].target == target && data[index].txn == txn &&
          data[index].cycle > after) begin
        found = data[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int data_to(int target, int unsigned after);
    int count;
    count = 0;
    foreach (data[index]) begin
      if (data[index].target == target && data[index].cycle > after) count++;
    end
    return count;
  endfunction

  function bit response_of(int slice, int target, int txn, rsp_op_e opcode, int unsigned after,
                           output port_rsp_t found);
    foreach (responses[index]) begin
      if (responses[index].slice == slice && responses[index].target == target &&
          responses[index].txn == txn && responses[index].opcode == opcode &&
          responses[index].cycle >= after) begin
        found = responses[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit ack_of(int slice, int source, int txn, int unsigned after,
                      output port_answer_t found);
    foreach (acks[index]) begin
      if (acks[index].slice == slice && acks[index].source == source &&
          acks[index].txn == txn && acks[index].cycle > after) begin
        found = acks[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit taken(int slice, int source, req_op_e opcode, line_addr_t line, int unsigned after);
    for (int index = 0; index < requests[slice].size(); index++) begin
      if (requests[slice][index].source == source && requests[slice][index].opcode == opcode &&
          requests[slice][index].line == line && requests[slice][index].cycle >= after) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Accesses of the line after a cycle
  function int count_of(ref int unsigned cycles[TB_SLICES][line_addr_t][$], line_addr_t line,
                        int unsigned after);
    int slice;
    int count;
    slice = mhn_addr::slice_of_line(line);
    count = 0;
    if (!cycles[slice].exists(line)) return 0;
    foreach (cycles[slice][line][index]) if (cycles[slice][line][index] > after) count++;
    return count;
  endfunction

  function int writes(line_addr_t line, int unsigned after = 0);
    return count_of(aw_cycles, line, after);
  endfunction

  function int reads(line_addr_t line, int unsigned after = 0);
    return count_of(ar_cycles, line, after);
  endfunction

  function int unsigned last_of(ref int unsigned cycles[TB_SLICES][line_addr_t][$],
                                line_addr_t line);
    int slice;
    slice = mhn_addr::slice_of_line(line);
    if (!cycles[slice].exists(line) || cycles[slice][line].size() == 0) return 0;
    return cycles[slice][line][$];
  endfunction

  function string summary();
    return $sformatf(
        "port log: offers %0d/%0d accepts %0d/%0d declines %0d/%0d unexpected answers %0d/%0d",
        offers[0],
        offers[1],
        accepts[0],
        accepts[1],
        declines[0],
        declines[1],
        unexpected[0],
        unexpected[1]
    );
  endfunction

endclass

// ----------------------------------------------------------------------------
// Common steps of the stash tests
// ----------------------------------------------------------------------------

class mhn_stash_test extends mhn_test;
  localparam int IoNode = NUM_CORES;
  localparam int Limit = 20000;

  mhn_stash_monitor monitor;
  int               checks;

  function new(mhn_env env);
    super.new(env);
    monitor = new(env);
  endfunction

  function void check(bit condition, string what);
    checks++;
    if (!condition) mhn_log::error(what);
  endfunction

  // Boot with stashing enabled on both slices
  task stash_boot();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) set_stash_enable(slice, 1'b1);
  endtask

  // After env.reset the CTRL shadow follows the register back to reset
  task stash_reset();
    env.reset();
    for (int slice = 0; slice < TB_SLICES; slice++) stash_enabled[slice] = 1'b0;
  endtask

  function void policy(int core, stash_policy_e value);
    env.cores[core].stash_policy = value;
  endfunction

  task io_stash(req_op_e opcode, line_addr_t line, int target, output mhn_io_req handle);
    handle = env.ios[0].issue_stash(opcode, line, target);
    env.wait_io_done(handle, Limit);
    check(handle.err == ERR_OK, $sformatf(
          "%s of %s for core %0d: Comp err %s",
          opcode.name(),
          mhn_addr::str(
              line
          ),
          target,
          handle.err.name()
          ));
  endtask

  task core_stash(int core, req_op_e opcode, line_addr_t line, int target,
                  output mhn_core_req handle);
    port_rsp_t comp;
    handle = env.cores[core].issue_stash(opcode, line, target);
    env.wait_done(handle, Limit);
    check(handle.err == ERR_OK, $sformatf(
          "core %0d %s of %s for core %0d: Comp err %s",
          core,
          opcode.name(),
          mhn_addr::str(
              line
          ),
          target,
          handle.err.name()
          ));
    if (monitor.response_of(
            mhn_addr::slice_of_line(line), core, handle.txn, RSP_COMP, handle.issue_cycle, comp
        )) begin
      check(comp.resp == ST_I, $sformatf(
            "core %0d %s: Comp Resp %s, expected I", core, opcode.name(), comp.resp.name()));
    end else begin
      check(1'b0, $sformatf("core %0d %s: no Comp at the port", core, opcode.name()));
    end
  endtask

  task wait_until_offers(line_addr_t line, int count, int limit = 5000);
    port_snoop_t found [$];
    int unsigned start;
    start = mhn_log::cycle;
    forever begin
      monitor.offers_of(line, found);
      if (found.size() >= count) break;
      if (mhn_log::cycle - start > limit) begin
        env.report_stuck();
        mhn_log::fatal($sformatf(
                       "%0d offers of %s after %0d cycles, expected %0d",
                       found.size(),
                       mhn_addr::str(
                           line
                       ),
                       limit,
                       count
                       ));
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_until_taken(int source, req_op_e opcode, line_addr_t line, int unsigned after);
    int unsigned start;
    start = mhn_log::cycle;
    while (!monitor.taken(
        mhn_addr::slice_of_line(line), source, opcode, line, after
    )) begin
      if (mhn_log::cycle - start > 5000) begin
        mhn_log::fatal(
            $sformatf(
            "%s of %0d for %s not taken in 5000 cycles", opcode.name(), source, mhn_addr::str(line)
            ));
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_until_seen(int core, line_addr_t line, int count);
    int unsigned start;
    start = mhn_log::cycle;
    while (env.cores[core].offers_seen(
        line
    ) < count) begin
      if (mhn_log::cycle - start > 5000) begin
        mhn_log::fatal($sformatf(
                       "core %0d saw %0d offers of %s in 5000 cycles, expected %0d",
                       core,
                       env.cores[core].offers_seen(
                           line
                       ),
                       mhn_addr::str(
                           line
                       ),
                       count
                       ));
      end
      env.wait_cycles(1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks of one stash at the ports
  // --------------------------------------------------------------------------

  // Exactly one SnpStash for the line, to the target, with the tracker index
  // as TxnID and the forward fields zero
  function port_snoop_t one_offer(line_addr_t line, int target, string what);
    port_snoop_t found[$];
    port_snoop_t none;
    monitor.offers_of(line, found);
    check(found.size() == 1, $sformatf("%s: %0d offers, expected 1", what, found.size()));
    if (found.size() == 0) return none;
    check(
        found[0].target == target && found[0].txn < NUM_TRK && found[0].fwd_nid == 0 &&
          found[0].fwd_txn == 0,
        $sformatf(
        "%s: SnpStash to %0d TxnID %0d FwdNID %0d FwdTxnID %0d, expected target %0d",
        what,
        found[0].target,
        found[0].txn,
        found[0].fwd_nid,
        found[0].fwd_txn,
        target
        ));
    return found[0];
  endfunction

  function void no_offer(line_addr_t line, string what);
    port_snoop_t found[$];
    monitor.offers_of(line, found);
    check(found.size() == 0, $sformatf("%s: %0d offers, expected none", what, found.size()));
  endfunction

  function port_answer_t answer(port_snoop_t offer, rsp_op_e expected, string what);
    port_answer_t found;
    if (!monitor.answer_of(offer, found)) begin
      check(1'b0, $sformatf("%s: no answer to the offer", what));
      return found;
    end
    check(found.opcode == expected && found.source == offer.target && found.err == ERR_OK,
          $sformatf(
          "%s: %s from %0d err %s, expected %s from %0d",
          what,
          found.opcode.name(),
          found.source,
          found.err.name(),
          expected.name(),
          offer.target
          ));
    return found;
  endfunction

  // The CompData of an accept: TxnID u, one DBID and Resp in both flits, and
  // a CompAck from the target that returns that DBID
  function void accepted_data(port_snoop_t offer, port_answer_t accept, cstate_e resp, bit dirty,
                              string what, resp_err_e err = ERR_OK, output int dbid);
    port_data_t   found;
    port_answer_t ack;
    dbid = -1;
    if (!monitor.data_of(offer.slice, offer.target, accept.dbid, accept.cycle, found)) begin
      check(1'b0, $sformatf("%s: no CompData to %0d with TxnID %0d", what, offer.target, accept.dbid
            ));
      return;
    end
    dbid = found.dbid;
    check(found.beats == 2'b11 && found.agree, $sformatf(
          "%s: CompData beats %b, flits agree %b", what, found.beats, found.agree));
    check(found.resp == resp && found.pass_dirty == dirty, $sformatf(
          "%s: CompData %s PassDirty %0b, expected %s PassDirty %0b",
          what,
          found.resp.name(),
          found.pass_dirty,
          resp.name(),
          dirty
          ));
    check(found.dbid == offer.txn || dbid_in_table(found.dbid), $sformatf(
          "%s: CompData DBID %0d, tracker %0d", what, found.dbid, offer.txn));
    check(found.first_err == err && found.second_err == err, $sformatf(
          "%s: CompData errors %s and %s, expected %s",
          what,
          found.first_err.name(),
          found.second_err.name(),
          err.name()
          ));
    if (monitor.ack_of(offer.slice, offer.target, accept.dbid, found.cycle, ack)) begin
      check(ack.dbid == found.dbid, $sformatf(
            "%s: CompAck DBID %0d, CompData gave %0d", what, ack.dbid, found.dbid));
    end else begin
      check(1'b0, $sformatf(
            "%s: no CompAck from %0d with TxnID %0d", what, offer.target, accept.dbid));
    end
  endfunction

  function void no_data(int target, int unsigned after, string what);
    check(monitor.data_to(target, after) == 0, $sformatf(
          "%s: %0d CompData flits to core %0d", what, monitor.data_to(target, after), target));
  endfunction

  function void expect_cache(int core, line_addr_t line, cache_state_e state, string what);
    check(env.cores[core].state_of(line) == state, $sformatf(
          "%s: core %0d holds %s in %s, expected %s",
          what,
          core,
          mhn_addr::str(
              line
          ),
          env.cores[core].state_of(
              line
          ).name(),
          state.name()
          ));
  endfunction

  // The entry of a line in the slice, read through the directory backdoor
  task slice_entry(line_addr_t line, output string text);
    dir_row_t   row;
    vic_entry_t victim;
    int         slice;
    int         set;
    slice = mhn_addr::slice_of_line(line);
    set   = mhn_addr::set_of(line);
    text  = "INV";
    dir_access.read_row(slice, set, row);
    for (int way = 0; way < NUM_WAYS; way++) begin
      entry_t stored;
      stored = row.ways[way].entry;
      if (stored.fmt == FMT_INV) continue;
      if (mhn_scoreboard::victim_line({stored.tag, set_idx_t'(set)}, slice) != line) continue;
      text = mhn_scoreboard::decode(stored.fmt, stored.sharers).str();
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(slice, index, victim);
      if (victim.vstate != VIC_VALID) continue;
      if (mhn_scoreboard::victim_line(victim.line, slice) != line) continue;
      text = mhn_scoreboard::decode(victim.fmt, victim.sharers).str();
    end
  endtask

  // The entry as the specification gives it, in the slice and in the model
  task expect_entry(line_addr_t line, string state, string what);
    string seen;
    slice_entry(line, seen);
    check(seen == state, $sformatf(
          "%s: slice entry of %s is %s, expected %s", what, mhn_addr::str(line), seen, state));
    seen = env.model.state_of(line).str();
    check(seen == state, $sformatf(
          "%s: model entry of %s is %s, expected %s", what, mhn_addr::str(line), seen, state));
  endtask

  function void expect_writes(line_addr_t line, int count, string what, int unsigned after = 0);
    check(monitor.writes(line, after) == count, $sformatf(
          "%s: %0d memory writes of %s, expected %0d",
          what,
          monitor.writes(
              line, after
          ),
          mhn_addr::str(
              line
          ),
          count
          ));
  endfunction

  function void expect_reads(line_addr_t line, int count, string what, int unsigned after = 0);
    check(monitor.reads(line, after) == count, $sformatf(
          "%s: %0d memory reads of %s, expected %0d",
          what,
          monitor.reads(
              line, after
          ),
          mhn_addr::str(
              line
          ),
          count
          ));
  endfunction

  // The Comp of the requester leaves no later than the cycle of the offer
  function void comp_before_offer(int slice, int source, int txn, int unsigned issued,
                                  port_snoop_t offer, string what);
    port_rsp_t comp;
    if (!monitor.response_of(slice, source, txn, RSP_COMP, issued, comp)) begin
      check(1'b0, $sformatf("%s: no Comp to %0d", what, source));
      return;
    end
    check(comp.cycle <= offer.cycle, $sformatf(
          "%s: Comp at %0d after the offer at %0d", what, comp.cycle, offer.cycle));
  endfunction

  // A write that did not go ahead: Comp after the BRESP of its write
  function void comp_after_bresp(mhn_io_req handle, string what);
    port_rsp_t   comp;
    int unsigned bresp;
    int          slice;
    slice = mhn_addr::slice_of_line(handle.line);
    bresp = monitor.last_of(monitor.b_cycles, handle.line);
    if (!monitor.response_of(slice, IoNode, handle.txn, RSP_COMP, handle.issue_cycle, comp)) begin
      check(1'b0, $sformatf("%s: no Comp at the port", what));
      return;
    end
    check(bresp != 0 && comp.cycle > bresp, $sformatf(
          "%s: Comp at %0d, BRESP at %0d", what, comp.cycle, bresp));
  endfunction

  function line_data_t merge(line_data_t old_line, line_data_t data, bit [63:0] be);
    line_data_t merged;
    merged = old_line;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (be[byte_index]) merged[byte_index*8+:8] = data[byte_index*8+:8];
    end
    return merged;
  endfunction

  // Counters of one slice against expected values
  task expect_counters(int slice, int offers, int accepts, int declines, string what);
    expect_reg(slice, REG_CNT_STASH_OFFER, '1, offers, {"CNT_STASH_OFFER ", what});
    expect_reg(slice, REG_CNT_STASH_ACCEPT, '1, accepts, {"CNT_STASH_ACCEPT ", what});
    expect_reg(slice, REG_CNT_STASH_DECLINE, '1, declines, {"CNT_STASH_DECLINE ", what});
    checks += 3;
  endtask

  // Counters against the port log, which holds every offer since reset
  task counters_match_ports(string what);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      expect_counters(slice, monitor.offers[slice], monitor.accepts[slice], monitor.declines[slice],
                      what);
    end
  endtask

  // Offers, accepts, declines and back-invalidations of each slice in the log
  task report_stash();
    env.report_stash();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit [31:0] offers;
      bit [31:0] accepts;
      bit [31:0] declines;
      bit [31:0] overflow;
      bit [31:0] other;
      read_reg(slice, REG_CNT_STASH_OFFER, offers);
      read_reg(slice, REG_CNT_STASH_ACCEPT, accepts);
      read_reg(slice, REG_CNT_STASH_DECLINE, declines);
      check_binv_counters(slice, overflow, other);
      check(offers == accepts + declines, $sformatf(
            "slice %0d: CNT_STASH_OFFER %0d, accepts %0d plus declines %0d",
            slice,
            offers,
            accepts,
            declines
            ));
      mhn_log::info($sformatf(
                    "[stash] slice %0d registers: offers %0d accepts %0d declines %0d back-invalidations overflow %0d other %0d",
                    slice,
                    offers,
                    accepts,
                    declines,
                    overflow,
                    other
                    ));
    end
  endtask

endclass

// ----------------------------------------------------------------------------
// Every stash request with accept and with decline
// ----------------------------------------------------------------------------

class test_stash_requests extends mhn_stash_test;
  localparam int FirstTarget = 10;
  localparam int Requester = 5;

  int next_target;

  function new(mhn_env env);
    super.new(env);
    next_target = FirstTarget;
  endfunction

  function int new_target();
    next_target++;
    return next_target;
  endfunction

  // A ReadShared of another core shows the entry: the target forwards SC,
  // or memory grants UC to a lone reader
  task read_after(line_addr_t line, int target, bit held, string what);
    mhn_core_req handle;
    int          reader;
    reader = target + 20;
    request(reader, REQ_READ_SHARED, line, handle);
    if (held) expect_grant(handle, ST_SC, target);
    else expect_grant(handle, ST_UC, HOME_NODE_BASE + mhn_addr::slice_of_line(line));
    checks++;
  endtask

  task write_case(req_op_e opcode, bit accept);
    line_addr_t   line;
    int           target;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    bit           full;
    int           dbid;
    line   = fresh_line(0);
    target = new_target();
    full   = opcode == REQ_WRITE_UNIQUE_FULL_STASH;
    what   = $sformatf("%s %s", opcode.name(), accept ? "accepted" : "declined");
    policy(target, accept ? STASH_ACCEPT : STASH_DECLINE);
    io_stash(opcode, line, target, handle);
    env.wait_quiet();

    offer = one_offer(line, target, what);
    comp_before_offer(0, IoNode, handle.txn, handle.issue_cycle, offer, what);
    reply = answer(offer, accept ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, what);
    if (accept) begin
      accepted_data(offer, reply, full ? ST_UD : ST_UC, full, what, ERR_OK, dbid);
      expect_cache(target, line, full ? CS_M : CS_E, what);
      expect_entry(line, $sformatf("EX(%0d)", target), what);
      expect_writes(line, full ? 0 : 1, what);
      expect_reads(line, full ? 0 : 1, what);
      if (!full) begin
        check(monitor.last_of(monitor.ar_cycles, line) > monitor.last_of(monitor.b_cycles, line),
              $sformatf("%s: memory read before the BRESP of the write", what));
      end
    end else begin
      no_data(target, offer.cycle, what);
      expect_cache(target, line, CS_I, what);
      expect_entry(line, "INV", what);
      expect_writes(line, 1, what);
      expect_reads(line, 0, what);
      check(env.mems[0].peek(line) == env.sb.latest(line), $sformatf(
            "%s: memory does not hold the written line", what));
    end
    read_after(line, target, accept, what);
  endtask

  task once_case(req_op_e opcode, int requester, bit accept, bit shared_before);
    line_addr_t   line;
    int           target;
    int           sharer;
    mhn_io_req    io_handle;
    mhn_core_req  core_handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    string        prior;
    cstate_e      granted;
    int           dbid;
    int           txn;
    int unsigned  issued;
    line = fresh_line(0);
    target = new_target();
    sharer = target + 30;
    what = $sformatf(
        "%s from %0d %s%s",
        opcode.name(),
        requester < 0 ? IoNode : requester,
        accept ? "accepted" : "declined",
        shared_before ? " with a sharer" : ""
    );
    if (shared_before) make_shared(line, '{sharer});
    env.wait_quiet();
    prior = env.model.state_of(line).str();
    policy(target, accept ? STASH_ACCEPT : STASH_DECLINE);
    if (requester < 0) begin
      io_stash(opcode, line, target, io_handle);
      txn    = io_handle.txn;
      issued = io_handle.issue_cycle;
    end else begin
      core_stash(requester, opcode, line, target, core_handle);
      txn    = core_handle.txn;
      issued = core_handle.issue_cycle;
    end
    env.wait_quiet();

    offer = one_offer(line, target, what);
    comp_before_offer(0, requester < 0 ? IoNode : requester, txn, issued, offer, what);
    reply = answer(offer, accept ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, what);
    if (accept) begin
      granted = opcode == REQ_STASH_ONCE_SHARED && shared_before ? ST_SC : ST_UC;
      accepted_data(offer, reply, granted, 1'b0, what, ERR_OK, dbid);
      expect_cache(target, line, granted == ST_SC ? CS_S : CS_E, what);
      if (granted == ST_SC) begin
        expect_entry(line, $sformatf("SH2(%0d,%0d)", sharer, target), what);
      end else begin
        expect_entry(line, $sformatf("EX(%0d)", target), what);
        if (shared_before) expect_cache(sharer, line, CS_I, what);
      end
      expect_reads(line, 1, what, issued);
    end else begin
      no_data(target, offer.cycle, what);
      expect_cache(target, line, CS_I, what);
      expect_entry(line, prior, what);
      expect_reads(line, 0, what, issued);
    end
    expect_writes(line, 0, what, issued);
    if (!shared_before) read_after(line, target, accept, what);
  endtask

  task run();
    stash_boot();
    monitor.start();
    write_case(REQ_WRITE_UNIQUE_FULL_STASH, 1'b1);
    write_case(REQ_WRITE_UNIQUE_FULL_STASH, 1'b0);
    write_case(REQ_WRITE_UNIQUE_PTL_STASH, 1'b1);
    write_case(REQ_WRITE_UNIQUE_PTL_STASH, 1'b0);
    once_case(REQ_STASH_ONCE_UNIQUE, -1, 1'b1, 1'b0);
    once_case(REQ_STASH_ONCE_UNIQUE, Requester, 1'b0, 1'b0);
    once_case(REQ_STASH_ONCE_UNIQUE, Requester, 1'b1, 1'b1);
    once_case(REQ_STASH_ONCE_SHARED, Requester, 1'b1, 1'b0);
    once_case(REQ_STASH_ONCE_SHARED, -1, 1'b0, 1'b0);
    once_case(REQ_STASH_ONCE_SHARED, -1, 1'b1, 1'b1);
    once_case(REQ_STASH_ONCE_SHARED, Requester, 1'b0, 1'b1);
    counters_match_ports("after the stash requests");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Write stashes whose target is the dirty owner, or holds the line
// ----------------------------------------------------------------------------

class test_stash_target_holder extends mhn_stash_test;
  localparam int Target = 12;
  localparam int Sharer = 13;
  localparam int Reader = 14;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // The snoop of the target for the line comes before the offer
  function void snooped_first(line_addr_t line, int target, snp_op_e expected, int unsigned after,
                              port_snoop_t offer, string what);
    port_snoop_t found[$];
    monitor.snoops_of(line, target, found);
    while (found.size() != 0 && found[0].cycle < after) void'(found.pop_front());
    check(found.size() == 1 && found[0].opcode == expected && found[0].cycle < offer.cycle,
          $sformatf(
          "%s: %0d snoops of the target, first %s, expected one %s before the offer",
          what,
          found.size(),
          found.size() != 0 ? found[0].opcode.name() : "none",
          expected.name()
          ));
  endfunction

  // The target owns the line dirty (UD), or clean (UC), or shares it (SC)
  task write_on_holder(req_op_e opcode, cache_state_e held, bit accept);
    line_addr_t   line;
    line_data_t   old_line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    mhn_core_req  later;
    string        what;
    bit           full;
    int           dbid;
    line = fresh_line(0);
    full = opcode == REQ_WRITE_UNIQUE_FULL_STASH;
    what = $sformatf("%s to the holder in %s, %s", opcode.name(), held.name(),
                     accept ? "accepted" : "declined");
    case (held)
      CS_M: make_owned(Target, line, 1'b1);
      CS_E: make_owned(Target, line, 1'b0);
      default: make_shared(line, '{Target, Sharer});
    endcase
    env.wait_quiet();
    old_line = env.sb.latest(line);
    policy(Target, accept ? STASH_ACCEPT : STASH_DECLINE);
    io_stash(opcode, line, Target, handle);
    env.wait_quiet();

    offer = one_offer(line, Target, what);
    snooped_first(line, Target, full || held == CS_S ? SNP_INVALIDATE : SNP_UNIQUE,
                  handle.issue_cycle, offer, what);
    reply = answer(offer, accept ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, what);
    if (!full) begin
      check(env.mems[0].peek(line) == merge(old_line, handle.wr_data, handle.wr_be), $sformatf(
            "%s: memory does not hold the old line merged with the write", what));
    end
    if (accept) begin
      accepted_data(offer, reply, full ? ST_UD : ST_UC, full, what, ERR_OK, dbid);
      expect_cache(Target, line, full ? CS_M : CS_E, what);
      expect_entry(line, $sformatf("EX(%0d)", Target), what);
      if (!full && env.cores[Target].lines.exists(line)) begin
        check(env.cores[Target].lines[line].data == merge(old_line, handle.wr_data, handle.wr_be),
              $sformatf("%s: the target holds other data than the merged line", what));
      end
      if (full) expect_writes(line, 0, what);
    end else begin
      no_data(Target, offer.cycle, what);
      expect_cache(Target, line, CS_I, what);
      expect_entry(line, "INV", what);
    end

    // A later ReadUnique moves the line on, dirty from the target after a full write
    request(Reader, REQ_READ_UNIQUE, line, later);
    if (accept) expect_grant(later, full ? ST_UD : ST_UC, Target);
    else expect_grant(later, ST_UC, HOME_NODE_BASE);
    checks++;
  endtask

  // A StashOnce to a holder: the target must decline and the entry stays
  task once_on_holder();
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    line = fresh_line(0);
    what = "StashOnceUnique to the owner";
    make_owned(Target, line, 1'b0);
    env.wait_quiet();
    policy(Target, STASH_ACCEPT);
    io_stash(REQ_STASH_ONCE_UNIQUE, line, Target, handle);
    env.wait_quiet();
    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_DECLINE, what);
    no_data(Target, offer.cycle, what);
    expect_cache(Target, line, CS_E, what);
    expect_entry(line, $sformatf("EX(%0d)", Target), what);
    expect_reads(line, 0, what, handle.issue_cycle);
  endtask

  // The entry still lists the target after a silent drop: a write stash
  // snoops it, and a StashOnce read for it finds EX(t) and gets UC
  task after_silent_drop();
    line_addr_t   line;
    line_addr_t   other;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    int           dbid;
    line  = fresh_line(0);
    other = fresh_line(0);
    make_owned(Target, line, 1'b0);
    make_owned(Target, other, 1'b0);
    env.cores[Target].silent_drop(line);
    env.cores[Target].silent_drop(other);
    env.wait_quiet();
    policy(Target, STASH_ACCEPT);

    io_stash(REQ_WRITE_UNIQUE_FULL_STASH, line, Target, handle);
    env.wait_quiet();
    offer = one_offer(line, Target, "write stash after a silent drop");
    snooped_first(line, Target, SNP_INVALIDATE, handle.issue_cycle, offer,
                  "write stash after a silent drop");
    reply = answer(offer, RSP_STASH_ACCEPT, "write stash after a silent drop");
    accepted_data(offer, reply, ST_UD, 1'b1, "write stash after a silent drop", ERR_OK, dbid);

    io_stash(REQ_STASH_ONCE_UNIQUE, other, Target, handle);
    env.wait_quiet();
    offer = one_offer(other, Target, "StashOnce after a silent drop");
    reply = answer(offer, RSP_STASH_ACCEPT, "StashOnce after a silent drop");
    accepted_data(offer, reply, ST_UC, 1'b0, "StashOnce after a silent drop", ERR_OK, dbid);
    expect_entry(other, $sformatf("EX(%0d)", Target), "StashOnce after a silent drop");
  endtask

  task run();
    stash_boot();
    monitor.start();
    write_on_holder(REQ_WRITE_UNIQUE_FULL_STASH, CS_M, 1'b1);
    write_on_holder(REQ_WRITE_UNIQUE_PTL_STASH, CS_M, 1'b1);
    write_on_holder(REQ_WRITE_UNIQUE_FULL_STASH, CS_E, 1'b1);
    write_on_holder(REQ_WRITE_UNIQUE_PTL_STASH, CS_E, 1'b0);
    write_on_holder(REQ_WRITE_UNIQUE_FULL_STASH, CS_S, 1'b0);
    write_on_holder(REQ_WRITE_UNIQUE_PTL_STASH, CS_S, 1'b1);
    once_on_holder();
    after_silent_drop();
    counters_match_ports("after the stashes to holders");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// S1: a declined write stash in front of a CleanUnique of its target
// ----------------------------------------------------------------------------

class test_stash_decline_cleanunique extends mhn_stash_test;
  localparam int Target = 0;
  localparam int Other = 1;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // The stash's SnpInvalidate to core 0 is held until its CleanUnique is in
  // the slice, so the CleanUnique waits behind the stash. With disable set,
  // STASH_EN is cleared before the offer point instead of core 0 declining.
  task one_case(bit disable_first);
    line_addr_t   line;
    mhn_io_req    stash;
    mhn_core_req  upgrade;
    mhn_core_req  writeback;
    port_snoop_t  offers    [$];
    port_answer_t reply;
    string        what;
    int unsigned  start;
    line = fresh_line(0);
    what = disable_first ? "S1 with STASH_EN cleared before the offer" : "S1 with a decline";
    make_shared(line, '{Target, Other});
    env.wait_quiet();
    expect_entry(line, $sformatf("SH2(%0d,%0d)", Target, Other), what);
    policy(Target, STASH_ACCEPT);
    env.cores[Target].hold_snoops(line);

    start = mhn_log::cycle;
    stash = env.ios[0].issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line, Target);
    while (env.cores[Target].snoops_waiting(
        line
    ) == 0) begin
      if (mhn_log::cycle - start > 5000) mhn_log::fatal($sformatf("%s: no snoop of core 0", what));
      env.wait_cycles(1);
    end
    upgrade = env.cores[Target].queue_request(REQ_CLEAN_UNIQUE, line);
    wait_until_taken(Target, REQ_CLEAN_UNIQUE, line, start);
    if (disable_first) set_stash_enable(0, 1'b0);
    env.wait_cycles(20);
    env.cores[Target].release_snoops(line);
    env.wait_io_done(stash, Limit);
    env.wait_done(upgrade, Limit);
    env.wait_quiet();

    monitor.offers_of(line, offers);
    if (disable_first) begin
      no_offer(line, what);
    end else begin
      check(offers.size() == 1, $sformatf("%s: %0d offers", what, offers.size()));
      if (offers.size() != 0) reply = answer(offers[0], RSP_STASH_DECLINE, what);
    end
    expect_writes(line, 1, what);
    check(upgrade.got_data && upgrade.granted == ST_UC, $sformatf(
          "%s: CleanUnique got %s %s, expected CompData UC",
          what,
          upgrade.got_data ? "CompData" : "Comp",
          upgrade.granted.name()
          ));
    expect_cache(Target, line, CS_E, what);
    expect_entry(line, $sformatf("EX(%0d)", Target), what);

    // What core 0 writes back is checked against the I/O data and its store
    env.cores[Target].store(line);
    request(Target, REQ_WRITE_BACK_FULL, line, writeback);
    if (disable_first) set_stash_enable(0, 1'b1);
    checkpoint();
  endtask

  task run();
    stash_boot();
    monitor.start();
    one_case(1'b0);
    one_case(1'b1);
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Targets with a request of the line open at the offer
// ----------------------------------------------------------------------------

class test_stash_busy_target extends mhn_stash_test;
  localparam int Target = 0;
  localparam int DataDelay = 300;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // A ReadShared of the target waits behind a WriteUniqueFullStash for it,
  // whose write data is held on the mesh
  task read_behind_write();
    line_addr_t   line;
    mhn_io_req    stash;
    mhn_core_req  read;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int unsigned  start;
    line = fresh_line(0);
    what = "ReadShared of the target behind a write stash";
    policy(Target, STASH_ACCEPT);
    env.xbar.add_rule(1'b1, IoNode, -1, int'(DAT_NON_COPY_BACK_WR_DATA), DataDelay, 2);
    start = mhn_log::cycle;
    stash = env.ios[0].issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line, Target);
    wait_until_taken(IoNode, REQ_WRITE_UNIQUE_FULL_STASH, line, start);
    read = env.cores[Target].queue_request(REQ_READ_SHARED, line);
    wait_until_taken(Target, REQ_READ_SHARED, line, start);
    env.wait_io_done(stash, Limit);
    env.wait_done(read, Limit);
    env.wait_quiet();
    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_DECLINE, what);
    check(read.done_cycle > offer.cycle, $sformatf("%s: the read completed before the offer", what
          ));
    expect_writes(line, 1, what);
    expect_grant(read, ST_UC, HOME_NODE_BASE);
    expect_cache(Target, line, CS_E, what);
    expect_entry(line, $sformatf("EX(%0d)", Target), what);
  endtask

  // The offer of a StashOnce reaches the target before the Comp of its Evict
  task evict_ahead();
    line_addr_t   line;
    mhn_io_req    stash;
    mhn_core_req  evict;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int unsigned  start;
    line = fresh_line(0);
    what = "StashOnce behind an Evict of the target";
    make_owned(Target, line, 1'b0);
    env.wait_quiet();
    policy(Target, STASH_ACCEPT);
    env.xbar.add_rule(1'b0, HOME_NODE_BASE, Target, int'(RSP_COMP), DataDelay, 1);
    start = mhn_log::cycle;
    evict = env.cores[Target].queue_request(REQ_EVICT, line);
    wait_until_taken(Target, REQ_EVICT, line, start);
    stash = env.ios[0].issue_stash(REQ_STASH_ONCE_UNIQUE, line, Target);
    env.wait_io_done(stash, Limit);
    env.wait_done(evict, Limit);
    env.wait_quiet();
    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_DECLINE, what);
    check(reply.cycle < evict.done_cycle, $sformatf(
          "%s: answer at %0d, Evict done at %0d", what, reply.cycle, evict.done_cycle));
    no_data(Target, offer.cycle, what);
    expect_entry(line, "INV", what);
  endtask

  // A StashOnce that names its own requester: the offer before the Comp is
  // declined, and after the Comp it may be accepted
  task own_requester(bit offer_first);
    line_addr_t   line;
    mhn_core_req  stash;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int           dbid;
    line = fresh_line(0);
    what = offer_first ? "StashOnce to itself, offer first" : "StashOnce to itself, Comp first";
    policy(Target, STASH_ACCEPT);
    if (offer_first) env.xbar.add_rule(1'b0, HOME_NODE_BASE, Target, int'(RSP_COMP), DataDelay, 1);
    else env.xbar.add_rule(1'b0, HOME_NODE_BASE, Target, 16 + int'(SNP_STASH), DataDelay, 1);
    stash = env.cores[Target].issue_stash(REQ_STASH_ONCE_UNIQUE, line, Target);
    env.wait_done(stash, Limit);
    env.wait_quiet();
    offer = one_offer(line, Target, what);
    if (offer_first) begin
      reply = answer(offer, RSP_STASH_DECLINE, what);
      no_data(Target, offer.cycle, what);
      expect_entry(line, "INV", what);
    end else begin
      reply = answer(offer, RSP_STASH_ACCEPT, what);
      accepted_data(offer, reply, ST_UC, 1'b0, what, ERR_OK, dbid);
      expect_cache(Target, line, CS_E, what);
      expect_entry(line, $sformatf("EX(%0d)", Target), what);
    end
  endtask

  task run();
    no_backpressure();
    stash_boot();
    monitor.start();
    read_behind_write();
    evict_ahead();
    own_requester(1'b1);
    own_requester(1'b0);
    counters_match_ports("after the busy targets");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// S2: a target taken offline with offers on the mesh, keeping rule 15
// ----------------------------------------------------------------------------

class test_stash_offline_fence extends mhn_stash_test;
  localparam int Target = 0;
  localparam int Offers = 3;
  localparam int DataDelay = 400;
  localparam int OfferDelay = 3000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task take_offline(int core);
    env.cores[core].go_offline();
    env.rule_check.offline[core] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      env.model.set_offline(slice, core, 1'b1);
      write_reg(slice, REG_OFFLINE_LO, 32'(1) << core);
    end
  endtask

  task run();
    line_addr_t          first;
    line_addr_t          lines  [$];
    mhn_io_req           handle;
    mhn_io_req           handles[$];
    mhn_core_req         evict;
    port_snoop_t         offer;
    port_answer_t        reply;
    int unsigned         fence;
    int unsigned         marked;
    int                  dbid;
    bit           [31:0] status;
    int unsigned         start;
    stash_boot();
    monitor.start();
    policy(Target, STASH_ACCEPT);

    // An accepted stash whose CompData is still on the mesh
    first = fresh_line(0);
    env.xbar.add_rule(1'b1, -1, Target, int'(DAT_COMP_DATA), DataDelay, 2);
    io_stash(REQ_STASH_ONCE_UNIQUE, first, Target, handle);
    start = mhn_log::cycle;
    while (!env.cores[Target].stash_open()) begin
      if (mhn_log::cycle - start > 5000) mhn_log::fatal("the first stash was not accepted");
      env.wait_cycles(1);
    end

    // Offers sent and held on the mesh, a StashOnce and two write stashes
    env.xbar.add_rule(1'b0, -1, Target, 16 + int'(SNP_STASH), OfferDelay, Offers);
    for (int index = 0; index < Offers; index++) begin
      lines.push_back(fresh_line(0));
      handles.push_back(
          env.ios[0].issue_stash(
          index == 0 ? REQ_STASH_ONCE_SHARED : REQ_WRITE_UNIQUE_FULL_STASH, lines[index], Target));
      wait_until_offers(lines[index], 1);
    end

    // Rule 15: decline from now on, complete what was accepted, then go offline
    fence = mhn_log::cycle;
    env.cores[Target].stash_quiesce();
    start = mhn_log::cycle;
    while (env.cores[Target].stash_open()) begin
      if (mhn_log::cycle - start > 5000) mhn_log::fatal("the accepted stash did not complete");
      env.wait_cycles(1);
    end
    request(Target, REQ_EVICT, first, evict);
    take_offline(Target);
    marked = mhn_log::cycle;
    check(monitor.open_offers() == Offers, $sformatf(
          "%0d offers open when the target was marked offline, expected %0d",
          monitor.open_offers(),
          Offers
          ));
    foreach (handles[index]) env.wait_io_done(handles[index], Limit);
    env.wait_quiet();

    offer = one_offer(first, Target, "accepted before the fence");
    reply = answer(offer, RSP_STASH_ACCEPT, "accepted before the fence");
    accepted_data(offer, reply, ST_UC, 1'b0, "accepted before the fence", ERR_OK, dbid);
    foreach (lines[index]) begin
      string what;
      what  = $sformatf("offer %0d on the mesh at the fence", index);
      offer = one_offer(lines[index], Target, what);
      reply = answer(offer, RSP_STASH_DECLINE, what);
      check(reply.cycle > marked, $sformatf("%s: answered before the offline mark", what));
      expect_entry(lines[index], "INV", what);
      if (index != 0) expect_writes(lines[index], 1, what);
    end
    no_data(Target, fence, "after the fence");

    // Purge of the offline core with stashing still enabled, then an offer
    // that is not sent
    write_reg(0, REG_PURGE_TARGET, Target);
    write_reg(0, REG_CTRL, 32'h7);
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 40 * NUM_SETS) mhn_log::fatal("purge busy too long");
    end while (status[1]);
    env.model.apply_purge(0, Target);
    lines.push_back(fresh_line(0));
    io_stash(REQ_STASH_ONCE_UNIQUE, lines[$], Target, handle);
    env.wait_quiet();
    no_offer(lines[$], "StashOnce to the purged core");
    counters_match_ports("after the fence");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// S3: the accept is served after STASH_EN is cleared or the target is marked
// offline between offer and answer
// ----------------------------------------------------------------------------

class test_stash_accept_after_disable extends mhn_stash_test;
  localparam int Target = 0;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // mark 0 clears STASH_EN, mark 1 sets the OFFLINE bit of the target in the
  // slice only, as a core that breaks rule 15 would see it
  task one_case(req_op_e opcode, bit mark_offline);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int           dbid;
    bit           full;
    line = fresh_line(0);
    full = opcode == REQ_WRITE_UNIQUE_FULL_STASH;
    what = $sformatf(
        "%s accepted after %s",
        opcode.name(),
        mark_offline ? "the target was marked offline" : "STASH_EN was cleared"
    );
    policy(Target, STASH_ACCEPT);
    env.cores[Target].stash_hold = 1'b1;
    handle = env.ios[0].issue_stash(opcode, line, Target);
    wait_until_seen(Target, line, 1);
    if (mark_offline) begin
      env.model.set_offline(0, Target, 1'b1);
      write_reg(0, REG_OFFLINE_LO, 32'(1) << Target);
    end else begin
      set_stash_enable(0, 1'b0);
    end
    env.wait_cycles(50);
    env.cores[Target].stash_release();
    env.cores[Target].stash_hold = 1'b0;
    env.wait_io_done(handle, Limit);
    env.wait_quiet();

    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_ACCEPT, what);
    accepted_data(offer, reply, full ? ST_UD : ST_UC, full, what, ERR_OK, dbid);
    expect_cache(Target, line, full ? CS_M : CS_E, what);
    expect_entry(line, $sformatf("EX(%0d)", Target), what);

    if (mark_offline) begin
      write_reg(0, REG_OFFLINE_LO, 32'h0);
      env.model.set_offline(0, Target, 1'b0);
    end else begin
      set_stash_enable(0, 1'b1);
    end
  endtask

  task run();
    stash_boot();
    monitor.start();
    one_case(REQ_STASH_ONCE_UNIQUE, 1'b0);
    one_case(REQ_STASH_ONCE_UNIQUE, 1'b1);
    one_case(REQ_WRITE_UNIQUE_FULL_STASH, 1'b0);
    one_case(REQ_STASH_ONCE_SHARED, 1'b1);
    counters_match_ports("after the late accepts");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// StashOnce served by an owner that forwards to the target
// ----------------------------------------------------------------------------

class test_stash_once_forward extends mhn_stash_test;
  localparam int Owner = 20;
  localparam int FirstTarget = 40;

  int Target;

  function new(mhn_env env);
    super.new(env);
    Target = FirstTarget;
  endfunction

  // A requester of -1 is the I/O requester, and the owner may be the requester
  task one_case(req_op_e opcode, bit dirty, int requester);
    line_addr_t   line;
    mhn_io_req    io_handle;
    mhn_core_req  core_handle;
    port_snoop_t  offer;
    port_snoop_t  forwards    [$];
    port_answer_t reply;
    port_answer_t ack;
    string        what;
    bit           unique_read;
    line = fresh_line(0);
    Target++;
    unique_read = opcode == REQ_STASH_ONCE_UNIQUE;
    what = $sformatf(
        "%s from %0d with a %s owner",
        opcode.name(),
        requester < 0 ? IoNode : requester,
        dirty ? "dirty" : "clean"
    );
    make_owned(Owner, line, dirty);
    env.wait_quiet();
    policy(Target, STASH_ACCEPT);
    if (requester < 0) io_stash(opcode, line, Target, io_handle);
    else core_stash(requester, opcode, line, Target, core_handle);
    env.wait_quiet();

    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_ACCEPT, what);
    monitor.snoops_of(line, Owner, forwards);
    while (forwards.size() != 0 && forwards[0].cycle < offer.cycle) void'(forwards.pop_front());
    check(forwards.size() == 1, $sformatf("%s: %0d snoops of the owner", what, forwards.size()));
    if (forwards.size() != 0) begin
      check(
          forwards[0].opcode == (unique_read ? SNP_UNIQUE_FWD : SNP_SHARED_FWD) &&
            forwards[0].fwd_nid == Target && forwards[0].fwd_txn == reply.dbid &&
            forwards[0].txn == offer.txn,
          $sformatf(
          "%s: %s TxnID %0d FwdNID %0d FwdTxnID %0d, expected tracker %0d, %0d, %0d",
          what,
          forwards[0].opcode.name(),
          forwards[0].txn,
          forwards[0].fwd_nid,
          forwards[0].fwd_txn,
          offer.txn,
          Target,
          reply.dbid
          ));
    end
    no_data(Target, offer.cycle, what);
    if (monitor.ack_of(0, Target, reply.dbid, offer.cycle, ack)) begin
      check(ack.dbid == offer.txn, $sformatf(
            "%s: CompAck DBID %0d, tracker %0d", what, ack.dbid, offer.txn));
    end else begin
      check(1'b0, $sformatf("%s: no CompAck from the target", what));
    end
    if (unique_read) begin
      expect_cache(Target, line, dirty ? CS_M : CS_E, what);
      expect_cache(Owner, line, CS_I, what);
      expect_entry(line, $sformatf("EX(%0d)", Target), what);
    end else begin
      expect_cache(Target, line, CS_S, what);
      expect_cache(Owner, line, CS_S, what);
      expect_entry(line, $sformatf("SH2(%0d,%0d)", Owner, Target), what);
    end
  endtask

  task run();
    stash_boot();
    monitor.start();
    one_case(REQ_STASH_ONCE_SHARED, 1'b1, -1);
    one_case(REQ_STASH_ONCE_SHARED, 1'b0, -1);
    one_case(REQ_STASH_ONCE_UNIQUE, 1'b1, -1);
    one_case(REQ_STASH_ONCE_UNIQUE, 1'b0, 30);
    one_case(REQ_STASH_ONCE_UNIQUE, 1'b1, Owner);
    one_case(REQ_STASH_ONCE_SHARED, 1'b1, Owner);
    counters_match_ports("after the forwarded stashes");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// No offer: STASH_EN clear or the target offline, at the lookup or later
// ----------------------------------------------------------------------------

class test_stash_no_offer extends mhn_stash_test;
  localparam int Target = 3;
  localparam int DataDelay = 300;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task set_offline(int core, bit value);
    env.model.set_offline(0, core, value);
    write_reg(0, REG_OFFLINE_LO, value ? 32'(1) << core : 32'h0);
  endtask

  // Plain behaviour: no offer, entry INV, memory written, Comp after BRESP
  task plain(req_op_e opcode, string why);
    line_addr_t line;
    mhn_io_req  handle;
    string      what;
    line = fresh_line(0);
    what = $sformatf("%s with %s", opcode.name(), why);
    make_shared(line, '{Target + 1});
    env.wait_quiet();
    policy(Target, STASH_ACCEPT);
    io_stash(opcode, line, Target, handle);
    env.wait_quiet();
    no_offer(line, what);
    comp_after_bresp(handle, what);
    expect_writes(line, 1, what);
    expect_entry(line, "INV", what);
    no_data(Target, handle.issue_cycle, what);
  endtask

  task once_plain(req_op_e opcode, string why);
    line_addr_t line;
    mhn_io_req  handle;
    string      what;
    line = fresh_line(0);
    what = $sformatf("%s with %s", opcode.name(), why);
    policy(Target, STASH_ACCEPT);
    io_stash(opcode, line, Target, handle);
    env.wait_quiet();
    no_offer(line, what);
    expect_reads(line, 0, what);
    expect_entry(line, "INV", what);
    no_data(Target, handle.issue_cycle, what);
  endtask

  // The lookup and the offer point see different settings. The snoop of a
  // sharer follows the lookup and is held, so the change lands between them.
  task crossing(bit enable_at_lookup, bit offline_later, string what);
    line_addr_t  line;
    mhn_io_req   handle;
    int unsigned start;
    int          sharer;
    line   = fresh_line(0);
    sharer = Target + 1;
    make_shared(line, '{sharer});
    env.wait_quiet();
    set_stash_enable(0, enable_at_lookup);
    policy(Target, STASH_ACCEPT);
    env.cores[sharer].hold_snoops(line);
    handle = env.ios[0].issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, line, Target);
    start  = mhn_log::cycle;
    while (env.cores[sharer].snoops_waiting(
        line
    ) == 0) begin
      if (mhn_log::cycle - start > 5000)
        mhn_log::fatal($sformatf("%s: no snoop of the sharer", what));
      env.wait_cycles(1);
    end
    if (offline_later) set_offline(Target, 1'b1);
    else set_stash_enable(0, !enable_at_lookup);
    env.wait_cycles(10);
    env.cores[sharer].release_snoops(line);
    env.wait_io_done(handle, Limit);
    env.wait_quiet();
    no_offer(line, what);
    expect_writes(line, 1, what);
    expect_entry(line, "INV", what);
    if (!enable_at_lookup) comp_after_bresp(handle, what);
    if (offline_later) set_offline(Target, 1'b0);
    set_stash_enable(0, 1'b1);
  endtask

  task run();
    boot();
    monitor.start();

    // STASH_EN left at its reset value
    plain(REQ_WRITE_UNIQUE_FULL_STASH, "STASH_EN clear");
    plain(REQ_WRITE_UNIQUE_PTL_STASH, "STASH_EN clear");
    once_plain(REQ_STASH_ONCE_UNIQUE, "STASH_EN clear");
    once_plain(REQ_STASH_ONCE_SHARED, "STASH_EN clear");
    expect_counters(0, 0, 0, 0, "with STASH_EN clear");

    // The target offline
    set_stash_enable(0, 1'b1);
    set_offline(Target, 1'b1);
    plain(REQ_WRITE_UNIQUE_FULL_STASH, "the target offline");
    plain(REQ_WRITE_UNIQUE_PTL_STASH, "the target offline");
    once_plain(REQ_STASH_ONCE_UNIQUE, "the target offline");
    set_offline(Target, 1'b0);
    expect_counters(0, 0, 0, 0, "with the target offline");

    // Changes between lookup and offer
    crossing(1'b0, 1'b0, "STASH_EN set after an INV lookup");
    crossing(1'b1, 1'b0, "STASH_EN cleared after an EX(t) lookup");
    crossing(1'b1, 1'b1, "the target taken offline after an EX(t) lookup");
    expect_counters(0, 0, 0, 0, "after the crossings");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// CompAck table full and free for the CompData of an accepted stash
// ----------------------------------------------------------------------------

class test_stash_ack_table extends mhn_stash_test;
  localparam int FirstReader = 20;
  localparam int Target = 4;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task one_stash(req_op_e opcode, bit table_full, int target);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int           dbid;
    bit           full;
    line = fresh_line(0);
    full = opcode == REQ_WRITE_UNIQUE_FULL_STASH;
    what = $sformatf("%s with the CompAck table %s", opcode.name(), table_full ? "full" : "free");
    policy(target, STASH_ACCEPT);
    io_stash(opcode, line, target, handle);
    wait_until_offers(line, 1);
    offer = one_offer(line, target, what);
    wait_until_seen(target, line, 1);
    while (env.cores[target].stash_open()) env.wait_cycles(1);
    env.wait_cycles(100);
    reply = answer(offer, RSP_STASH_ACCEPT, what);
    accepted_data(offer, reply, full ? ST_UD : ST_UC, full, what, ERR_OK, dbid);
    if (table_full)
      check(dbid == offer.txn, $sformatf("%s: DBID %0d, expected tracker %0d", what, dbid, offer.txn
            ));
    else check(dbid_in_table(dbid), $sformatf("%s: DBID %0d outside the table", what, dbid));
  endtask

  task run();
    mhn_core_req readers[$];
    line_addr_t  lines  [$];
    int unsigned start;
    no_backpressure();
    stash_boot();
    monitor.start();

    // Reads whose CompAck is held fill the table
    for (int index = 0; index < NUM_ACK; index++) begin
      lines.push_back(fresh_line(0));
      env.cores[FirstReader+index].hold_ack(lines[index]);
      readers.push_back(env.cores[FirstReader+index].queue_request(REQ_READ_UNIQUE, lines[index]));
    end
    start = mhn_log::cycle;
    foreach (lines[index]) begin
      while (!env.cores[FirstReader+index].ack_is_held(
          lines[index]
      )) begin
        if (mhn_log::cycle - start > Limit) mhn_log::fatal("reads did not fill the table");
        env.wait_cycles(1);
      end
      check(dbid_in_table(readers[index].dbid), $sformatf(
            "read %0d holds DBID %0d, not a table entry", index, readers[index].dbid));
    end
    one_stash(REQ_STASH_ONCE_UNIQUE, 1'b1, Target);
    one_stash(REQ_WRITE_UNIQUE_FULL_STASH, 1'b1, Target + 1);
    one_stash(REQ_WRITE_UNIQUE_PTL_STASH, 1'b1, Target + 2);

    // The table drains, and the next stashes hand over to an entry
    foreach (lines[index]) env.cores[FirstReader+index].release_ack(lines[index]);
    foreach (readers[index]) env.wait_done(readers[index], Limit);
    env.wait_quiet();
    one_stash(REQ_STASH_ONCE_SHARED, 1'b0, Target + 3);
    one_stash(REQ_WRITE_UNIQUE_FULL_STASH, 1'b0, Target + 4);
    one_stash(REQ_WRITE_UNIQUE_PTL_STASH, 1'b0, Target + 5);
    env.wait_quiet();
    counters_match_ports("after the CompAck table cases");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Memory read errors for the target and write errors after the Comp
// ----------------------------------------------------------------------------

class test_stash_mem_err extends mhn_stash_test;
  localparam int Target = 6;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task read_error(req_op_e opcode, bit [1:0] rresp, resp_err_e expected);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int           dbid;
    line = fresh_line(0);
    what = $sformatf("%s with RRESP %0d", opcode.name(), rresp);
    env.mems[0].read_error[line] = rresp;
    env.model.read_error[line] = rresp;
    policy(Target, STASH_ACCEPT);
    io_stash(opcode, line, Target, handle);
    env.wait_quiet();
    env.mems[0].read_error.delete(line);
    env.model.read_error.delete(line);
    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_ACCEPT, what);
    accepted_data(offer, reply, ST_UC, 1'b0, what, expected, dbid);
    expect_entry(line, $sformatf("EX(%0d)", Target), what);
  endtask

  // The Comp carries OK although the write fails, and the error is logged
  task write_error(req_op_e opcode, bit [1:0] bresp);
    line_addr_t          line;
    mhn_io_req           handle;
    port_snoop_t         offer;
    port_answer_t        reply;
    string               what;
    bit           [47:0] pa;
    line = fresh_line(0);
    pa = mhn_addr::pa_of(line);
    what = $sformatf("declined %s with BRESP %0d", opcode.name(), bresp);
    env.mems[0].write_error[line] = bresp;
    env.sb.lost_lines[line] = 1'b1;
    policy(Target, STASH_DECLINE);
    write_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_MEM_WERR);
    io_stash(opcode, line, Target, handle);
    env.wait_quiet();
    offer = one_offer(line, Target, what);
    reply = answer(offer, RSP_STASH_DECLINE, what);
    expect_writes(line, 1, what);
    expect_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_MEM_WERR, 32'(1) << IRQ_MEM_WERR, {
               what, ": MEM_WERR"});
    expect_reg(0, REG_WERR_ADDR_LO, '1, pa[31:0], {what, ": WERR_ADDR_LO"});
    expect_reg(0, REG_WERR_ADDR_HI, 32'h8003_ffff,
               32'h8000_0000 | (32'(bresp) << 16) | 32'(pa[47:32]), {what, ": WERR_ADDR_HI"});
    expect_entry(line, "INV", what);
    write_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_MEM_WERR);
    checks += 3;
  endtask

  task run();
    stash_boot();
    monitor.start();
    read_error(REQ_WRITE_UNIQUE_PTL_STASH, AXI_RESP_SLVERR, ERR_DERR);
    read_error(REQ_STASH_ONCE_UNIQUE, AXI_RESP_DECERR, ERR_NDERR);
    read_error(REQ_STASH_ONCE_SHARED, AXI_RESP_SLVERR, ERR_DERR);
    write_error(REQ_WRITE_UNIQUE_PTL_STASH, AXI_RESP_SLVERR);
    write_error(REQ_WRITE_UNIQUE_FULL_STASH, AXI_RESP_DECERR);
    counters_match_ports("after the memory errors");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Answers that are errors: bad err, SnpResp, no offer open, snoop data
// ----------------------------------------------------------------------------

class test_stash_err_answer extends mhn_stash_test;
  localparam int Target = 7;
  localparam int Stray = 8;

  bit [31:0] unexp_before;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task expect_unexp(int added, string what);
    expect_reg(0, REG_UNEXP_COUNT, '1, unexp_before + added, {what, ": UNEXP_COUNT"});
    unexp_before += added;
    checks++;
  endtask

  task expect_logged(rsp_op_e opcode, int txn, int source, string what);
    expect_reg(0, REG_UNEXP_INFO, 32'hcfff_7f00,
               32'h8000_0000 | (32'(opcode) << 24) | (32'(txn) << 16) | (32'(source) << 8), {
               what, ": UNEXP_INFO"});
    expect_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_UNEXP, 32'(1) << IRQ_UNEXP, {what, ": UNEXP"});
    write_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_UNEXP);
    checks += 2;
  endtask

  // The wrong answer reaches the open offer from another core, so the
  // target's own decline arrives afterwards with no offer open
  task wrong_answer(req_op_e request_op, rsp_op_e opcode, resp_err_e err, string what);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t offer;
    bit   [31:0]  declines;
    line = fresh_line(0);
    policy(Target, STASH_DECLINE);
    env.cores[Target].stash_hold = 1'b1;
    read_reg(0, REG_CNT_STASH_DECLINE, declines);
    handle = env.ios[0].issue_stash(request_op, line, Target);
    wait_until_seen(Target, line, 1);
    offer = one_offer(line, Target, what);
    env.rule_check.allowed_violations++;
    env.cores[Stray].send_stash_answer_raw(0, offer.txn, opcode, err, 9);
    env.wait_io_done(handle, Limit);
    env.wait_cycles(50);
    expect_unexp(1, what);
    expect_logged(opcode, offer.txn, Stray, what);
    expect_reg(0, REG_CNT_STASH_DECLINE, '1, declines + 1, {what, ": counted as a decline"});
    no_data(Target, offer.cycle, what);
    no_data(Stray, offer.cycle, what);

    env.cores[Target].stash_release();
    env.cores[Target].stash_hold = 1'b0;
    env.wait_quiet();
    expect_unexp(1, {what, ", then the target's decline"});
    expect_logged(RSP_STASH_DECLINE, offer.txn, Target, {what, ", then the target's decline"});
    expect_reg(0, REG_CNT_STASH_DECLINE, '1, declines + 1, {what, ": one decline counted"});
    expect_entry(line, "INV", what);
    expect_reads(line, 0, what);
    if (op_is_stash_write(request_op)) expect_writes(line, 1, what);
  endtask

  // An accept or decline that names a tracker with no offer open
  task no_offer_open(rsp_op_e opcode, string what);
    bit [31:0] offers;
    bit [31:0] accepts;
    bit [31:0] declines;
    read_reg(0, REG_CNT_STASH_OFFER, offers);
    read_reg(0, REG_CNT_STASH_ACCEPT, accepts);
    read_reg(0, REG_CNT_STASH_DECLINE, declines);
    env.rule_check.allowed_violations++;
    env.cores[Stray].send_stash_answer_raw(0, NUM_TRK - 1, opcode, ERR_OK, 3);
    env.wait_quiet();
    expect_unexp(1, what);
    expect_logged(opcode, NUM_TRK - 1, Stray, what);
    expect_counters(0, offers, accepts, declines, what);
  endtask

  // Snoop data to an open offer is dropped, and the offer waits for its answer
  task snoop_data(string what);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t offer;
    dat_flit_t    flit;
    bit   [31:0]  declines;
    line = fresh_line(0);
    policy(Target, STASH_DECLINE);
    env.cores[Target].stash_hold = 1'b1;
    read_reg(0, REG_CNT_STASH_DECLINE, declines);
    handle = env.ios[0].issue_stash(REQ_STASH_ONCE_SHARED, line, Target);
    wait_until_seen(Target, line, 1);
    offer = one_offer(line, Target, what);
    for (int beat = 0; beat < 2; beat++) begin
      flit         = '0;
      flit.tgt_id  = node_id_t'(HOME_NODE_BASE);
      flit.src_id  = node_id_t'(Stray);
      flit.txn_id  = txn_id_t'(offer.txn);
      flit.opcode  = DAT_SNP_RESP_DATA;
      flit.resp    = ST_I;
      flit.data_id = beat[0];
      flit.be      = '1;
      flit.data    = {8{32'h5eed_0000 + beat}};
      env.xbar.inject_dat(0, flit);
    end
    env.wait_io_done(handle, Limit);
    env.wait_cycles(50);
    check(monitor.open_offers() == 1, $sformatf(
          "%s: %0d offers open after the snoop data", what, monitor.open_offers()));
    expect_unexp(2, what);
    write_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_UNEXP);
    env.cores[Target].stash_release();
    env.cores[Target].stash_hold = 1'b0;
    env.wait_quiet();
    void'(answer(offer, RSP_STASH_DECLINE, what));
    expect_unexp(0, {what, ", then the target's decline"});
    expect_reg(0, REG_CNT_STASH_DECLINE, '1, declines + 1, {what, ": the decline counted"});
  endtask

  task run();
    stash_boot();
    monitor.start();
    unexp_before = 0;
    env.model.strays_expected = 1'b1;
    wrong_answer(REQ_STASH_ONCE_UNIQUE, RSP_STASH_ACCEPT, ERR_DERR, "StashAccept with DERR");
    wrong_answer(REQ_STASH_ONCE_SHARED, RSP_STASH_DECLINE, ERR_NDERR, "StashDecline with NDERR");
    wrong_answer(REQ_STASH_ONCE_UNIQUE, RSP_SNP_RESP, ERR_OK, "SnpResp to an open offer");
    wrong_answer(REQ_WRITE_UNIQUE_FULL_STASH, RSP_SNP_RESP_FWDED, ERR_OK,
                 "SnpRespFwded to the open offer of a write stash");
    wrong_answer(REQ_WRITE_UNIQUE_PTL_STASH, RSP_STASH_ACCEPT, ERR_NDERR,
                 "StashAccept with NDERR to a write stash");
    no_offer_open(RSP_STASH_ACCEPT, "StashAccept with no offer open");
    no_offer_open(RSP_STASH_DECLINE, "StashDecline with no offer open");
    snoop_data("snoop data to an open offer");
    counters_match_ports("after the error answers");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Field checks of stash requests
// ----------------------------------------------------------------------------

class test_stash_field_checks extends mhn_stash_test;
  localparam int Core = 30;
  localparam int Target = 31;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task refused(int kind, bit [4:0] opcode, int target, string what);
    req_flit_t flit;
    mhn_core_req handle;
    bit [31:0] info;
    line_addr_t line;
    line        = fresh_line(0);
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    flit.opcode = req_op_e'(opcode);
    flit.addr   = mhn_addr::pa_of(line);
    flit.size   = 3'(target >> 3);
    flit.amo_op = amo_op_e'(target & 7);
    handle      = env.cores[Core].issue_raw(flit);
    env.wait_done(handle, Limit);
    env.wait_quiet();
    check(handle.err == ERR_NDERR, $sformatf(
          "%s: Comp err %s, expected NDERR", what, handle.err.name()));
    expect_reg(0, REG_REQERR_SEEN, 32'h7f, 32'(1) << kind, {what, ": REQERR_SEEN"});
    read_reg(0, REG_REQERR_INFO, info);
    check(info[31] && info[2:0] == 3'(kind) && info[20:16] == opcode && info[14:8] == Core,
          $sformatf("%s: REQERR_INFO %08h", what, info));
    no_offer(line, what);
    write_reg(0, REG_REQERR_SEEN, 32'h7f);
    write_reg(0, REG_IRQ_STATUS, 32'(1) << IRQ_REQ_ERR);
  endtask

  task allowed_from_io(req_op_e opcode, int target);
    line_addr_t   line;
    mhn_io_req    handle;
    port_snoop_t  offer;
    port_answer_t reply;
    string        what;
    int           dbid;
    line = fresh_line(0);
    what = $sformatf("%s from I/O for core %0d", opcode.name(), target);
    policy(target, STASH_ACCEPT);
    io_stash(opcode, line, target, handle);
    env.wait_quiet();
    offer = one_offer(line, target, what);
    reply = answer(offer, RSP_STASH_ACCEPT, what);
    accepted_data(offer, reply, ST_UC, 1'b0, what, ERR_OK, dbid);
    expect_reg(0, REG_REQERR_SEEN, 32'h7f, 32'h0, {what, ": REQERR_SEEN"});
  endtask

  task run();
    bit [31:0] accepted;
    bit [31:0] accepted_after;
    stash_boot();
    monitor.start();
    read_reg(0, REG_CNT_REQ, accepted);
    refused(FIELD_CLASS, 5'h10, Target, "WriteUniqueFullStash from a core");
    refused(FIELD_CLASS, 5'h11, 0, "WriteUniquePtlStash from a core");
    refused(FIELD_OPCODE, 5'h0e, Target, "opcode 0x0e");
    refused(FIELD_OPCODE, 5'h0f, Target, "opcode 0x0f");
    refused(FIELD_OPCODE, 5'h14, Target, "opcode 0x14");
    refused(FIELD_OPCODE, 5'h17, Target, "opcode 0x17");
    read_reg(0, REG_CNT_REQ, accepted_after);
    check(accepted_after == accepted, $sformatf(
          "CNT_REQ %0d after refused requests, before %0d", accepted_after, accepted));
    allowed_from_io(REQ_STASH_ONCE_UNIQUE, Target);
    allowed_from_io(REQ_STASH_ONCE_SHARED, 63);
    allowed_from_io(REQ_STASH_ONCE_UNIQUE, 0);
    counters_match_ports("after the field checks");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// CTRL.STASH_EN, the three counters and the ID
// ----------------------------------------------------------------------------

class test_stash_regs extends mhn_stash_test;
  localparam int Target = 9;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t   line;
    mhn_io_req    handle;
    bit    [31:0] requests_before;
    bit    [31:0] requests_after;
    boot();
    monitor.start();

    // ID and CTRL
    expect_reg(0, REG_ID, '1, 32'h4d48_4e11, "ID");
    expect_reg(0, REG_CTRL, '1, 32'h1, "CTRL at reset");
    write_reg(0, REG_CTRL, 32'h4);
    expect_reg(0, REG_CTRL, '1, 32'h4, "CTRL with STASH_EN alone");
    env.apbs[0].write_strobed(REG_CTRL, 32'h0, 4'he);
    expect_reg(0, REG_CTRL, '1, 32'h4, "CTRL after a write without lane 0");
    write_reg(0, REG_CTRL, 32'hffff_fffd);
    expect_reg(0, REG_CTRL, '1, 32'h5, "CTRL after ones but PURGE_START");
    expect_reg(1, REG_CTRL, '1, 32'h1, "CTRL of the other slice");
    expect_counters(0, 0, 0, 0, "at reset");
    stash_enabled[0] = 1'b1;

    // Two accepts, two declines and one stash that is not offered
    read_reg(0, REG_CNT_REQ, requests_before);
    for (int index = 0; index < 4; index++) begin
      policy(Target, index % 2 == 0 ? STASH_ACCEPT : STASH_DECLINE);
      io_stash(index < 2 ? REQ_STASH_ONCE_UNIQUE : REQ_WRITE_UNIQUE_FULL_STASH, fresh_line(0),
               Target, handle);
      env.wait_quiet();
    end
    write_reg(0, REG_OFFLINE_LO, 32'(1) << Target);
    env.model.set_offline(0, Target, 1'b1);
    io_stash(REQ_STASH_ONCE_SHARED, fresh_line(0), Target, handle);
    env.wait_quiet();
    write_reg(0, REG_OFFLINE_LO, 32'h0);
    env.model.set_offline(0, Target, 1'b0);
    expect_counters(0, 4, 2, 2, "after two accepts, two declines and one stash not offered");
    expect_counters(1, 0, 0, 0, "of the other slice");
    read_reg(0, REG_CNT_REQ, requests_after);
    check(requests_after - requests_before == 5, $sformatf(
          "CNT_REQ counted %0d of 5 stash requests", requests_after - requests_before));

    // One offer open: offers are one more than accepts and declines
    line = fresh_line(0);
    policy(Target, STASH_ACCEPT);
    env.cores[Target].stash_hold = 1'b1;
    handle = env.ios[0].issue_stash(REQ_STASH_ONCE_SHARED, line, Target);
    wait_until_seen(Target, line, 1);
    expect_counters(0, 5, 2, 2, "with one offer open");
    env.cores[Target].stash_release();
    env.cores[Target].stash_hold = 1'b0;
    env.wait_io_done(handle, Limit);
    env.wait_quiet();
    expect_counters(0, 5, 3, 2, "after the open offer was accepted");

    // Any write clears a counter, whatever its strobes
    env.apbs[0].write_strobed(REG_CNT_STASH_OFFER, 32'hffff_ffff, 4'h0);
    write_reg(0, REG_CNT_STASH_ACCEPT, 32'h1234_5678);
    write_reg(0, REG_CNT_STASH_DECLINE, 32'h0);
    expect_counters(0, 0, 0, 0, "after writes");

    // Reset returns STASH_EN to 0
    stash_reset();
    env.wait_scrub();
    expect_reg(0, REG_CTRL, '1, 32'h1, "CTRL after reset");
    checkpoint();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Reset with offers and CompData in flight, and the first cycle after it
// ----------------------------------------------------------------------------

class test_stash_reset_mid extends mhn_stash_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // CompData of an accepted stash on its way to the target
  function bit stash_data_in_flight();
    foreach (env.xbar.to_core_dat[index]) begin
      dat_flit_t flit;
      flit = env.xbar.to_core_dat[index].flit;
      if (flit.opcode != DAT_COMP_DATA || flit.tgt_id >= NUM_CORES) continue;
      if (!env.cores[flit.tgt_id].by_txn.exists(flit.txn_id)) continue;
      if (env.cores[flit.tgt_id].by_txn[flit.txn_id].accepted_stash) return 1'b1;
    end
    return 1'b0;
  endfunction

  task run();
    bit [31:0] value;
    int unsigned start;
    if (env.cfg.stash_pct == 0) env.cfg.stash_pct = 40;
    stash_boot();
    monitor.start();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    for (int round = 0; round < 2; round++) begin
      env.start_random(env.cfg.requests_per_core);
      start = mhn_log::cycle;
      while (!(monitor.open_offers() != 0 && stash_data_in_flight())) begin
        if (mhn_log::cycle - start > Limit) begin
          mhn_log::fatal("no offer and stash CompData in flight together to reset in");
        end
        env.wait_cycles(1);
      end
      mhn_log::info($sformatf("reset with %0d offers open", monitor.open_offers()));
      stash_reset();
      @(negedge env.vifs[0].clk);
      read_reg(0, REG_ID, value);
      check(value == ID_VALUE, $sformatf("ID %08h in the first cycle after reset", value));
      expect_reg(0, REG_CTRL, '1, 32'h1, "CTRL after reset");
      expect_counters(0, 0, 0, 0, "after reset");
      env.wait_scrub();
      for (int slice = 0; slice < TB_SLICES; slice++) set_stash_enable(slice, 1'b1);
    end
    env.start_random(env.cfg.requests_per_core / 2);
    env.wait_quiet();
    counters_match_ports("after the resets");
    checkpoint();
    report_stash();
    env.finish($sformatf("%0d stash checks; %s", checks, monitor.summary()));
  endtask
endclass

// ----------------------------------------------------------------------------
// Random mix with stash requests
// ----------------------------------------------------------------------------

class test_stash_random extends mhn_stash_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    bit victims;
    victims = !$test$plusargs("vic_off");
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) set_stash_enable(slice, 1'b1, victims);
    monitor.start();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    env.start_random(env.cfg.requests_per_core);
    env.wait_quiet();
    checkpoint();
    counters_match_ports("after the random mix");
    report_stash();
    if (env.cfg.stash_pct > 0) begin
      check(
          monitor.accepts[0] + monitor.accepts[1] != 0 &&
            monitor.declines[0] + monitor.declines[1] != 0,
          $sformatf("random mix with no accept or no decline: %s", monitor.summary()));
    end
    env.finish($sformatf(
               "stash mix %0d%%, accept %0d%%, VIC_EN %0b; %s",
               env.cfg.stash_pct,
               env.cfg.stash_accept_pct,
               victims,
               monitor.summary()
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_stash_test_create(string name, mhn_env env);
  test_stash_requests             requests_test;
  test_stash_target_holder        target_holder_test;
  test_stash_decline_cleanunique  decline_cleanunique_test;
  test_stash_busy_target          busy_target_test;
  test_stash_offline_fence        offline_fence_test;
  test_stash_accept_after_disable accept_after_disable_test;
  test_stash_once_forward         once_forward_test;
  test_stash_no_offer             no_offer_test;
  test_stash_ack_table            ack_table_test;
  test_stash_mem_err              mem_err_test;
  test_stash_err_answer           err_answer_test;
  test_stash_field_checks         field_checks_test;
  test_stash_regs                 regs_test;
  test_stash_reset_mid            reset_mid_test;
  test_stash_random               random_test;
  case (name)
    "stash_requests": begin
      requests_test = new(env);
      return requests_test;
    end
    "stash_target_holder": begin
      target_holder_test = new(env);
      return target_holder_test;
    end
    "stash_decline_cleanunique": begin
      decline_cleanunique_test = new(env);
      return decline_cleanunique_test;
    end
    "stash_busy_target": begin
      busy_target_test = new(env);
      return busy_target_test;
    end
    "stash_offline_fence": begin
      offline_fence_test = new(env);
      return offline_fence_test;
    end
    "stash_accept_after_disable": begin
      accept_after_disable_test = new(env);
      return accept_after_disable_test;
    end
    "stash_once_forward": begin
      once_forward_test = new(env);
      return once_forward_test;
    end
    "stash_no_offer": begin
      no_offer_test = new(env);
      return no_offer_test;
    end
    "stash_ack_table": begin
      ack_table_test = new(env);
      return ack_table_test;
    end
    "stash_mem_err": begin
      mem_err_test = new(env);
      return mem_err_test;
    end
    "stash_err_answer": begin
      err_answer_test = new(env);
      return err_answer_test;
    end
    "stash_field_checks": begin
      field_checks_test = new(env);
      return field_checks_test;
    end
    "stash_regs": begin
      regs_test = new(env);
      return regs_test;
    end
    "stash_reset_mid": begin
      reset_mid_test = new(env);
      return reset_mid_test;
    end
    "stash_random": begin
      random_test = new(env);
      return random_test;
    end
    default: return null;
  endcase
endfunction
