// ============================================================================
// mhn_tests_store.svh  Line store: atomic runs, write port and distances
// ============================================================================

// ----------------------------------------------------------------------------
// Port events of one slice
// ----------------------------------------------------------------------------

typedef struct {
  int unsigned cycle;
  int          node;
  int          opcode;
  int          txn;
  int          data_id;
  line_addr_t  line;
  int          in_opcode;
  bit          out_valid;
} store_event_t;

class mhn_store_monitor;

  virtual mhn_port_if vif;
  int unsigned        cycle;

  store_event_t       reqs         [$];
  store_event_t       dat_in       [$];
  store_event_t       rsp_in       [$];
  store_event_t       dat_out      [$];
  store_event_t       ar_shown     [$];
  store_event_t       w_shown      [$];
  store_event_t       r_shown      [$];
  store_event_t       r_taken      [$];
  int unsigned        rready_low;
  int unsigned        r_blocked;

  // Flits offered and not taken in the previous cycle
  bit                 dat_out_held;
  bit                 ar_held;
  bit                 w_held;
  bit                 r_held;
  bit                 w_second;

  function new(virtual mhn_port_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    reqs.delete();
    dat_in.delete();
    rsp_in.delete();
    dat_out.delete();
    ar_shown.delete();
    w_shown.delete();
    r_shown.delete();
    r_taken.delete();
    rready_low = 0;
    r_blocked  = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        dat_out_held = 1'b0;
        ar_held      = 1'b0;
        w_held       = 1'b0;
        r_held       = 1'b0;
        w_second     = 1'b0;
      end else begin
        sample ();
      end
    end
  endtask

  function store_event_t blank();
    store_event_t entry;
    entry           = '{default: 0};
    entry.cycle     = cycle;
    entry.in_opcode = -1;
    return entry;
  endfunction

  function void sample ();
    store_event_t entry;
    int           in_opcode;

    in_opcode = -1;
    if (vif.dat_in_valid && vif.dat_in_ready) in_opcode = int'(vif.dat_in_flit.opcode);

    if (vif.req_valid && vif.req_ready) begin
      entry        = blank();
      entry.node   = int'(vif.req_flit.src_id);
      entry.opcode = int'(vif.req_flit.opcode);
      entry.txn    = int'(vif.req_flit.txn_id);
      entry.line   = vif.req_flit.addr[47:6];
      reqs.push_back(entry);
    end

    if (vif.dat_in_valid && vif.dat_in_ready) begin
      entry         = blank();
      entry.node    = int'(vif.dat_in_flit.src_id);
      entry.opcode  = int'(vif.dat_in_flit.opcode);
      entry.txn     = int'(vif.dat_in_flit.txn_id);
      entry.data_id = int'(vif.dat_in_flit.data_id);
      dat_in.push_back(entry);
    end

    if (vif.rsp_in_valid && vif.rsp_in_ready) begin
      entry        = blank();
      entry.node   = int'(vif.rsp_in_flit.src_id);
      entry.opcode = int'(vif.rsp_in_flit.opcode);
      entry.txn    = int'(vif.rsp_in_flit.txn_id);
      rsp_in.push_back(entry);
    end

    if (vif.dat_out_valid && !dat_out_held) begin
      entry         = blank();
      entry.node    = int'(vif.dat_out_flit.tgt_id);
      entry.opcode  = int'(vif.dat_out_flit.opcode);
      entry.txn     = int'(vif.dat_out_flit.txn_id);
      entry.data_id = int'(vif.dat_out_flit.data_id);
      dat_out.push_back(entry);
    end
    dat_out_held = vif.dat_out_valid && !vif.dat_out_ready;

    if (vif.arvalid && !ar_held) begin
      entry      = blank();
      entry.txn  = int'(vif.arid);
      entry.line = vif.araddr[47:6];
      ar_shown.push_back(entry);
    end
    ar_held = vif.arvalid && !vif.arready;

    if (vif.wvalid && !w_held && !w_second) w_shown.push_back(blank());
    if (vif.wvalid && vif.wready) w_second = !w_second;
    w_held = vif.wvalid && !vif.wready;

    if (vif.rvalid && !r_held) begin
      entry           = blank();
      entry.txn       = int'(vif.rid);
      entry.data_id   = int'(vif.rlast);
      entry.in_opcode = in_opcode;
      entry.out_valid = vif.dat_out_valid;
      r_shown.push_back(entry);
    end
    if (vif.rvalid && vif.rready) begin
      entry           = blank();
      entry.txn       = int'(vif.rid);
      entry.data_id   = int'(vif.rlast);
      entry.in_opcode = in_opcode;
      r_taken.push_back(entry);
    end
    r_held = vif.rvalid && !vif.rready;

    if (!vif.rready) rready_low++;
    if (vif.rvalid && !vif.rready) r_blocked++;
  endfunction

  // --------------------------------------------------------------------------
  // Queries, each giving a cycle or -1
  // --------------------------------------------------------------------------

  function int first_req(int node);
    foreach (reqs[index]) if (reqs[index].node == node) return int'(reqs[index].cycle);
    return -1;
  endfunction

  function int txn_of_req(int node);
    foreach (reqs[index]) if (reqs[index].node == node) return reqs[index].txn;
    return -1;
  endfunction

  function int last_dat_in(int node, int opcode);
    int last;
    last = -1;
    foreach (dat_in[index]) begin
      if (dat_in[index].node == node && dat_in[index].opcode == opcode)
        last = int'(dat_in[index].cycle);
    end
    return last;
  endfunction

  function int last_rsp_in(int node, int opcode);
    int last;
    last = -1;
    foreach (rsp_in[index]) begin
      if (rsp_in[index].node == node && rsp_in[index].opcode == opcode)
        last = int'(rsp_in[index].cycle);
    end
    return last;
  endfunction

  function int first_dat_out(int node, int txn);
    foreach (dat_out[index]) begin
      if (dat_out[index].node == node && dat_out[index].txn == txn)
        return int'(dat_out[index].cycle);
    end
    return -1;
  endfunction

  function int first_ar();
    return ar_shown.size() != 0 ? int'(ar_shown[0].cycle) : -1;
  endfunction

  function int first_w();
    return w_shown.size() != 0 ? int'(w_shown[0].cycle) : -1;
  endfunction

  // ARID of the last read of a line
  function int read_id(line_addr_t line);
    int id;
    id = -1;
    foreach (ar_shown[index]) if (ar_shown[index].line == line) id = ar_shown[index].txn;
    return id;
  endfunction

  function int last_r_taken(int id);
    int last;
    last = -1;
    foreach (r_taken[index]) if (r_taken[index].txn == id) last = int'(r_taken[index].cycle);
    return last;
  endfunction

endclass

// ----------------------------------------------------------------------------
// A DAT or RSP message held on the mesh and released at planned cycles
// ----------------------------------------------------------------------------

class mhn_store_held;
  int slice;
  int node;
  int opcode;
  bit is_dat;
  int flits;
  int slot   [2];
endclass

// One atomic and the source of its old line
class mhn_store_amo;
  int          node;
  int          owner;
  line_addr_t  line;
  amo_desc_t   amo;
  bit          by_read;
  int          aim;
  int          done_at;
  mhn_core_req core_req;
  mhn_io_req   io_req;

  function resp_err_e err();
    return core_req != null ? core_req.err : io_req.err;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Common steps of the line store tests
// ----------------------------------------------------------------------------

class mhn_store_test extends mhn_amo_test;

  // Extra mesh delay of a held flit, and the lead of a release. Held flits are
  // given their due cycles in one step, so only their offsets matter.
  localparam int Hold = 1000000;
  localparam int Lead = 4;

  mhn_store_monitor monitors[TB_SLICES];
  mhn_store_held    held    [        $];

  function new(mhn_env env);
    super.new(env);
    for (int slice = 0; slice < TB_SLICES; slice++) monitors[slice] = new(env.vifs[slice]);
  endfunction

  task start_monitors();
    fork
      monitors[0].run();
      monitors[1].run();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Held messages
  // --------------------------------------------------------------------------

  function mhn_store_held hold(int slice, int node, int opcode, bit is_dat = 1'b1);
    mhn_store_held message;
    message        = new();
    message.slice  = slice;
    message.node   = node;
    message.opcode = opcode;
    message.is_dat = is_dat;
    message.flits  = is_dat ? 2 : 1;
    message.slot   = '{-1, -1};
    env.xbar.add_rule(is_dat, node, HOME_NODE_BASE + slice, opcode, Hold, message.flits);
    held.push_back(message);
    return message;
  endfunction

  function bit held_flit(int unsigned due);
    return due > mhn_log::cycle + Hold / 2;
  endfunction

  function int queued(mhn_store_held message);
    int count;
    count = 0;
    if (message.is_dat) begin
      for (int index = 0; index < env.xbar.to_slice_dat[message.slice].size(); index++) begin
        if (env.xbar.to_slice_dat[message.slice][index].flit.src_id == node_id_t'(message.node) &&
            int'(env.xbar.to_slice_dat[message.slice][index].flit.opcode) == message.opcode &&
            held_flit(
                env.xbar.to_slice_dat[message.slice][index].due
            )) begin
          count++;
        end
      end
    end else begin
      for (int index = 0; index < env.xbar.to_slice_rsp[message.slice].size(); index++) begin
        if (env.xbar.to_slice_rsp[message.slice][index].flit.src_id == node_id_t'(message.node) &&
            int'(env.xbar.to_slice_rsp[message.slice][index].flit.opcode) == message.opcode &&
            held_flit(
                env.xbar.to_slice_rsp[message.slice][index].due
            )) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  task wait_held(int limit = 3000);
    int unsigned start;
    start = mhn_log::cycle;
    foreach (held[index]) begin
      while (queued(
          held[index]
      ) < held[index].flits) begin
        if (mhn_log::cycle - start > limit) begin
          env.report_stuck();
          mhn_log::fatal($sformatf(
                         "node %0d: %0d of %0d held flits of opcode %0d on the mesh",
                         held[index].node,
                         queued(
                             held[index]
                         ),
                         held[index].flits,
                         held[index].opcode
                         ));
        end
        env.wait_cycles(1);
      end
    end
  endtask

  function mhn_store_held held_match(int slice, bit is_dat, int node, int opcode);
    foreach (held[index]) begin
      if (held[index].slice == slice && held[index].is_dat == is_dat &&
          held[index].node == node && held[index].opcode == opcode) begin
        return held[index];
      end
    end
    return null;
  endfunction

  // Flit k of a message is taken at the port in cycle base + slot[k]
  function void release_held(int slice, int unsigned base);
    mhn_store_held message;
    for (int index = 0; index < env.xbar.to_slice_dat[slice].size(); index++) begin
      dat_flit_t flit;
      flit = env.xbar.to_slice_dat[slice][index].flit;
      if (!held_flit(env.xbar.to_slice_dat[slice][index].due)) continue;
      message = held_match(slice, 1'b1, int'(flit.src_id), int'(flit.opcode));
      if (message == null || message.slot[flit.data_id] < 1) begin
        mhn_log::error(
            $sformatf(
            "slice %0d: held DAT flit of node %0d has no planned cycle", slice, flit.src_id));
        env.xbar.to_slice_dat[slice][index].due = base;
        continue;
      end
      env.xbar.to_slice_dat[slice][index].due = base + message.slot[flit.data_id] - 1;
    end
    for (int index = 0; index < env.xbar.to_slice_rsp[slice].size(); index++) begin
      rsp_flit_t flit;
      flit = env.xbar.to_slice_rsp[slice][index].flit;
      if (!held_flit(env.xbar.to_slice_rsp[slice][index].due)) continue;
      message = held_match(slice, 1'b0, int'(flit.src_id), int'(flit.opcode));
      if (message == null || message.slot[0] < 1) begin
        mhn_log::error(
            $sformatf(
            "slice %0d: held RSP flit of node %0d has no planned cycle", slice, flit.src_id));
        env.xbar.to_slice_rsp[slice][index].due = base;
        continue;
      end
      env.xbar.to_slice_rsp[slice][index].due = base + message.slot[0] - 1;
    end
    held.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Memory reads held by the memory model
  // --------------------------------------------------------------------------

  function int read_index(int slice, line_addr_t line);
    for (int index = 0; index < env.mems[slice].reads.size(); index++) begin
      if (env.mems[slice].reads[index].line == line && env.mems[slice].reads[index].beat == 0) begin
        return index;
      end
    end
    return -1;
  endfunction

  task wait_read(int slice, line_addr_t line, int limit = 3000);
    int unsigned start;
    start = mhn_log::cycle;
    while (read_index(
        slice, line
    ) < 0) begin
      if (mhn_log::cycle - start > limit) begin
        env.report_stuck();
        mhn_log::fatal($sformatf("slice %0d: no AR for %s", slice, mhn_addr::str(line)));
      end
      env.wait_cycles(1);
    end
  endtask

  // The first R beat is offered in cycle base + slot, the second in the next
  // cycle unless another read becomes due first
  function void plan_read(int slice, line_addr_t line, int slot, int unsigned base);
    int index;
    index = read_index(slice, line);
    if (index < 0) begin
      mhn_log::error($sformatf("slice %0d: no held read of %s", slice, mhn_addr::str(line)));
      return;
    end
    env.mems[slice].reads[index].due = base + slot - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  function mhn_store_amo new_atomic(int node, line_addr_t line, amo_desc_t amo);
    mhn_store_amo atomic;
    atomic       = new();
    atomic.node  = node;
    atomic.line  = line;
    atomic.amo   = amo;
    atomic.owner = -1;
    return atomic;
  endfunction

  function void start_atomic(mhn_store_amo atomic);
    if (atomic.node < NUM_CORES) begin
      atomic.core_req = env.cores[atomic.node].queue_atomic(atomic.amo, atomic.line);
    end else begin
      atomic.io_req = env.ios[atomic.node-NUM_CORES].queue_atomic(atomic.amo, atomic.line);
    end
  endfunction

  task wait_atomic(mhn_store_amo atomic, int limit = 4000);
    if (atomic.core_req != null) env.wait_done(atomic.core_req, limit);
    else env.wait_io_done(atomic.io_req, limit);
    atomics++;
    if (atomic.err() != ERR_OK) begin
      mhn_log::error($sformatf(
                     "node %0d: %s on %s ended with %s",
                     atomic.node,
                     mhn_amo_ref::str(
                         atomic.amo
                     ),
                     mhn_addr::str(
                         atomic.line
                     ),
                     atomic.err().name()
                     ));
    end
  endtask

  // The cycle in which the last flit or beat that the atomic waits for was taken
  function int completion(mhn_store_monitor monitor, mhn_store_amo atomic);
    int operand;
    int old_line;
    operand = monitor.last_dat_in(atomic.node, int'(DAT_NON_COPY_BACK_WR_DATA));
    if (atomic.owner >= 0) old_line = monitor.last_dat_in(atomic.owner, int'(DAT_SNP_RESP_DATA));
    else old_line = monitor.last_r_taken(monitor.read_id(atomic.line));
    if (operand < 0 || old_line < 0) return -1;
    return operand > old_line ? operand : old_line;
  endfunction

  // Memory against the scoreboard for a line that no cache holds dirty
  function void check_memory(int slice, line_addr_t line, string what);
    if (env.mems[slice].peek(line) != env.sb.latest(line)) begin
      mhn_log::error(
          $sformatf(
          "slice %0d %s: memory of %s differs from the last write", slice, what, mhn_addr::str(line)
          ));
    end
  endfunction

  function void quiet_ports();
    no_backpressure();
    env.cfg.r_interleave_pct = 0;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Atomics whose messages complete together, with DAT in busy in their runs
// ----------------------------------------------------------------------------

// The last message of an atomic is either its memory read or a DAT in flit
// (the operand, or the owner's snoop data), so at most two complete in one
// cycle. A group of four takes all eight buffer lines, so writebacks and I/O
// writes join only the groups of two, and in a group of four the DAT in
// traffic during the runs is the group's own later flits.
//
// Two pairs ending in consecutive cycles need an R beat in the cycle after a
// DAT in flit, which the slice may hold back with RREADY low, so that aim is
// tried but not required. The second pair of the other groups of four ends
// SecondPair cycles after the first, outside that window.
class test_store_amo_pairs extends mhn_store_test;
  localparam int Aim = 30;
  localparam int SecondPair = 4;
  localparam int FirstRequester = 40;
  localparam int FirstOwner = 48;
  localparam int FirstWriter = 56;
  localparam int IoWriter = 6;

  int trials;
  int aims_met;
  int pairs_same;
  int pairs_next;
  int fours_same;
  int fours_tight;
  int fours_next;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Aimed completions, relative to the first
  function void plan_group(ref mhn_store_amo group[$], int size, bit same, int variant);
    if (size == 2) begin
      group[0].by_read = same || variant % 2 == 0;
      group[0].aim     = 0;
      group[1].aim     = same ? 0 : 1;
    end else if (same) begin
      group[0].by_read = 1'b1;
      group[0].aim     = 0;
      group[1].aim     = 0;
      group[2].by_read = 1'b1;
      group[2].aim     = variant < 2 ? 1 : SecondPair;
      group[3].aim     = group[2].aim;
    end else begin
      foreach (group[index]) group[index].aim = index;
      group[0].by_read = variant % 2 == 1;
    end
  endfunction

  task trial(int slice, int size, bit same, int variant);
    mhn_store_monitor monitor;
    mhn_store_amo     group      [$];
    mhn_store_amo     reads_last [$];
    mhn_store_held    operands   [$];
    mhn_store_held    answers    [$];
    mhn_store_held    fillers    [$];
    line_addr_t       wb_lines   [$];
    mhn_core_req      writebacks [$];
    mhn_io_req        writes     [$];
    int               early_dat;
    int               early_read;
    int               next_free;
    int               low;
    int               aim_low;
    int               seen       [$];
    bit               met;
    int unsigned      base;
    string            aimed_text;
    string            seen_text;

    monitor = monitors[slice];
    trials++;

    // Requesters and line sources
    for (int index = 0; index < size; index++) begin
      int node;
      node = (index + variant) % 2 == 0 ? FirstRequester + index : NUM_CORES + index;
      group.push_back(new_atomic(node, fresh_line(slice), mhn_amo_ref::random_desc()));
    end
    plan_group(group, size, same, variant);
    foreach (group[index]) begin
      if (!group[index].by_read && (index + variant / 2) % 2 == 1) begin
        group[index].owner = FirstOwner + index;
        make_owned(group[index].owner, group[index].line, 1'b1);
      end
    end
    if (size == 2) begin
      for (int index = 0; index < 2; index++) begin
        wb_lines.push_back(fresh_line(slice));
        make_owned(FirstWriter + index, wb_lines[index], 1'b1);
      end
    end
    env.wait_quiet();
    monitor.clear();

    // Every DAT in message and memory read is held
    foreach (group[index]) begin
      operands.push_back(hold(slice, group[index].node, int'(DAT_NON_COPY_BACK_WR_DATA)));
      answers.push_back(group[index].owner >= 0 ? hold(
                        slice, group[index].owner, int'(DAT_SNP_RESP_DATA)) : null);
    end
    if (size == 2) begin
      fillers.push_back(hold(slice, FirstWriter, int'(DAT_COPY_BACK_WR_DATA)));
      fillers.push_back(hold(slice, NUM_CORES + IoWriter, int'(DAT_NON_COPY_BACK_WR_DATA)));
      fillers.push_back(hold(slice, FirstWriter + 1, int'(DAT_COPY_BACK_WR_DATA)));
      fillers.push_back(hold(slice, NUM_CORES + IoWriter + 1, int'(DAT_NON_COPY_BACK_WR_DATA)));
      writebacks.push_back(env.cores[FirstWriter].queue_request(REQ_WRITE_BACK_FULL, wb_lines[0]));
      writebacks.push_back(env.cores[FirstWriter+1].queue_request(REQ_WRITE_BACK_FULL, wb_lines[1]
                           ));
      writes.push_back(env.ios[IoWriter].queue_request(REQ_WRITE_UNIQUE_FULL, fresh_line(slice)));
      writes.push_back(env.ios[IoWriter+1].queue_request(REQ_WRITE_UNIQUE_PTL, fresh_line(slice)));
    end
    env.mems[slice].hold_reads = 1'b1;
    foreach (group[index]) start_atomic(group[index]);
    wait_held();
    foreach (group[index]) if (group[index].owner < 0) wait_read(slice, group[index].line);

    // Early messages first, then the last messages at Aim plus the aimed offset
    base       = mhn_log::cycle + Lead;
    early_dat  = 1;
    early_read = 1;
    foreach (group[index]) begin
      mhn_store_amo atomic;
      atomic = group[index];
      if (atomic.by_read) begin
        operands[index].slot = '{early_dat, early_dat + 1};
        early_dat += 2;
        reads_last.push_back(atomic);
      end else if (atomic.owner >= 0) begin
        operands[index].slot = '{early_dat, early_dat + 1};
        answers[index].slot  = '{early_dat + 2, Aim + atomic.aim};
        early_dat += 3;
      end else begin
        operands[index].slot = '{early_dat, Aim + atomic.aim};
        early_dat += 1;
        plan_read(slice, atomic.line, early_read, base);
        early_read += 2;
      end
    end

    // Two reads ending in consecutive cycles interleave their beats, so the one
    // ahead in the memory's queue ends first
    if (reads_last.size() == 2 && reads_last[1].aim == 1) begin
      if (read_index(slice, reads_last[1].line) < read_index(slice, reads_last[0].line)) begin
        reads_last.reverse();
        reads_last[0].aim = 0;
        reads_last[1].aim = 1;
      end
      plan_read(slice, reads_last[0].line, Aim - 1, base);
      plan_read(slice, reads_last[1].line, Aim - 2, base);
    end else begin
      foreach (reads_last[index]) begin
        plan_read(slice, reads_last[index].line, Aim + reads_last[index].aim - 1, base);
      end
    end

    next_free = Aim + 2;
    foreach (fillers[index]) begin
      fillers[index].slot = '{next_free, next_free + 1};
      next_free += 2;
    end

    release_held(slice, base);
    env.mems[slice].hold_reads = 1'b0;
    foreach (group[index]) wait_atomic(group[index]);
    foreach (writebacks[index]) env.wait_done(writebacks[index], 4000);
    foreach (writes[index]) env.wait_io_done(writes[index], 4000);
    env.wait_quiet();

    // Completions seen at the ports against the aim
    low     = -1;
    aim_low = Aim;
    foreach (group[index]) begin
      group[index].done_at = completion(monitor, group[index]);
      if (group[index].done_at < 0) begin
        mhn_log::error(
            $sformatf(
            "slice %0d: atomic of node %0d has no completion at the ports", slice, group[index].node
            ));
        return;
      end
      if (low < 0 || group[index].done_at < low) low = group[index].done_at;
      if (group[index].aim < aim_low) aim_low = group[index].aim;
    end
    met        = 1'b1;
    aimed_text = "";
    seen_text  = "";
    foreach (group[index]) begin
      seen.push_back(group[index].done_at - low);
      if (group[index].done_at - low != group[index].aim - aim_low) met = 1'b0;
      aimed_text = {aimed_text, $sformatf(" %0d", group[index].aim - aim_low)};
      seen_text  = {seen_text, $sformatf(" %0d", group[index].done_at - low)};
    end
    seen.sort();
    if (met) aims_met++;
    if (size == 2 && seen[1] == 0) pairs_same++;
    if (size == 2 && seen[1] == 1) pairs_next++;
    if (size == 4 && seen[1] == 0 && seen[2] > 0 && seen[2] == seen[3]) fours_same++;
    if (size == 4 && seen[1] == 0 && seen[2] == 1 && seen[3] == 1) fours_tight++;
    if (size == 4 && seen[0] == 0 && seen[1] == 1 && seen[2] == 2 && seen[3] == 3) fours_next++;
    mhn_log::info($sformatf(
                  "slice %0d variant %0d: %0d atomics aimed at%s, last messages taken at%s, RREADY low %0d cycles",
                  slice,
                  variant,
                  size,
                  aimed_text,
                  seen_text,
                  monitor.rready_low
                  ));
  endtask

  task run();
    quiet_ports();
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    env.cfg.watchdog_cycles  = 3000;
    start_monitors();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int size = 2; size <= 4; size += 2) begin
        for (int same = 1; same >= 0; same--) begin
          for (int variant = 0; variant < 4; variant++) trial(slice, size, same[0], variant);
        end
      end
    end
    checkpoint();
    if (pairs_same == 0) mhn_log::error("no two atomics had their last messages in one cycle");
    if (pairs_next == 0)
      mhn_log::error("no two atomics had their last messages in consecutive cycles");
    if (fours_same == 0)
      mhn_log::error("no four atomics had their last messages two in each of two cycles");
    if (fours_next == 0)
      mhn_log::error("no four atomics had their last messages in four consecutive cycles");
    env.finish($sformatf(
               "%0d groups, %0d as aimed; pairs in one cycle %0d, in consecutive cycles %0d; fours two by two %0d (in consecutive cycles %0d), one a cycle %0d; %0d atomics, %0d checked by the model",
               trials,
               aims_met,
               pairs_same,
               pairs_next,
               fours_same,
               fours_tight,
               fours_next,
               atomics,
               env.model.atomics_checked
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// An R beat for a buffer line in the cycle of a CopyBackWrData flit
// ----------------------------------------------------------------------------

// The read is a ReadUnique on SH2, whose data waits in a buffer line for the
// snoop responses, or the old line of an atomic on a line in no cache. The
// snoop responses are held past the beats, so DAT out stays idle.
class test_store_r_meets_in extends mhn_store_test;
  localparam int Writer = 20;
  localparam int Reader = 21;
  localparam int SharerA = 22;
  localparam int SharerB = 23;
  localparam int Requester = 3;
  localparam int Copyback = 12;
  localparam int FirstOffset = -1;
  localparam int LastOffset = 2;

  int trials;
  int collisions;
  int blocked;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task trial(int slice, bit atomic, int offset);
    mhn_store_monitor monitor;
    mhn_store_held    copyback;
    mhn_store_held    operand;
    mhn_store_held    answers     [$];
    mhn_store_amo     amo_request;
    mhn_core_req      writeback;
    mhn_core_req      reader;
    line_addr_t       written;
    line_addr_t       target;
    int unsigned      base;
    int               id;
    int               met;

    monitor = monitors[slice];
    trials++;
    written = fresh_line(slice);
    target  = fresh_line(slice);
    make_owned(Writer, written, 1'b1);
    if (!atomic) make_shared(target, '{SharerA, SharerB});
    env.wait_quiet();
    monitor.clear();

    copyback = hold(slice, Writer, int'(DAT_COPY_BACK_WR_DATA));
    if (atomic) begin
      operand = hold(slice, NUM_CORES + Requester, int'(DAT_NON_COPY_BACK_WR_DATA));
    end else begin
      answers.push_back(hold(slice, SharerA, int'(RSP_SNP_RESP), 1'b0));
      answers.push_back(hold(slice, SharerB, int'(RSP_SNP_RESP), 1'b0));
    end
    env.mems[slice].hold_reads = 1'b1;
    writeback = env.cores[Writer].queue_request(REQ_WRITE_BACK_FULL, written);
    if (atomic) begin
      amo_request = new_atomic(NUM_CORES + Requester, target, mhn_amo_ref::random_desc());
      start_atomic(amo_request);
    end else begin
      reader = env.cores[Reader].queue_request(REQ_READ_UNIQUE, target);
    end
    wait_held();
    wait_read(slice, target);

    base          = mhn_log::cycle + Lead;
    copyback.slot = '{Copyback, Copyback + 1};
    if (atomic) operand.slot = '{1, 2};
    foreach (answers[index]) answers[index].slot[0] = Copyback + 10 + index;
    plan_read(slice, target, Copyback + offset, base);
    release_held(slice, base);
    env.mems[slice].hold_reads = 1'b0;

    env.wait_done(writeback, 4000);
    if (atomic) wait_atomic(amo_request);
    else env.wait_done(reader, 4000);
    env.wait_quiet();
    if (!atomic) expect_grant(reader, ST_UC);
    check_memory(slice, written, "writeback");
    if (atomic) check_memory(slice, target, "atomic");

    // Beats offered in a cycle that took a CopyBackWrData flit, with DAT out idle
    id  = monitor.read_id(target);
    met = 0;
    foreach (monitor.r_shown[index]) begin
      if (monitor.r_shown[index].txn == id &&
          monitor.r_shown[index].in_opcode == int'(DAT_COPY_BACK_WR_DATA) &&
          !monitor.r_shown[index].out_valid) begin
        met++;
      end
    end
    collisions += met;
    blocked += monitor.r_blocked;
    if (offset <= 1 && met == 0) begin
      mhn_log::error($sformatf(
                     "slice %0d %s offset %0d: no R beat met a CopyBackWrData flit",
                     slice,
                     atomic ? "atomic" : "ReadUnique",
                     offset
                     ));
    end
    mhn_log::info($sformatf(
                  "slice %0d %s offset %0d: %0d beats met a CopyBackWrData flit, R held %0d cycles",
                  slice,
                  atomic ? "atomic old line" : "ReadUnique on SH2",
                  offset,
                  met,
                  monitor.r_blocked
                  ));
  endtask

  task run();
    quiet_ports();
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    env.cfg.watchdog_cycles  = 3000;
    start_monitors();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int offset = FirstOffset; offset <= LastOffset; offset++)
        trial(slice, kind[0], offset);
      end
    end
    checkpoint();
    env.finish($sformatf(
               "%0d trials, %0d R beats met a CopyBackWrData flit with DAT out idle, R held %0d cycles, %0d atomics",
               trials,
               collisions,
               blocked,
               atomics
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Zero-load distances at the ports
// ----------------------------------------------------------------------------

// Release 1.0 distances, measured at zero load with a mesh latency of 1, a
// memory latency of 20 and a BRESP latency of 2. +release_timing expects them
// unchanged, to check the test on release 1.0.
class test_store_distances extends mhn_store_test;
  localparam int ReadMiss = 6;
  localparam int AtomicIoW = 39;
  localparam int AtomicIoData = 46;
  localparam int AtomicCoreW = 39;
  localparam int AtomicCoreData = 46;
  localparam int WritebackW = 4;
  localparam int UniqueData = 4;
  localparam int OnceData = 6;
  localparam int Writer = 9;
  localparam int Owner = 14;
  localparam int Reader = 13;
  localparam int SharerA = 11;
  localparam int SharerB = 12;
  localparam int AnswerDelay = 40;

  int    store_read;
  int    atomic_low;
  int    atomic_high;
  string figures;

  function new(mhn_env env);
    super.new(env);
    store_read  = 1;
    atomic_low  = 2;
    atomic_high = 3;
    if ($test$plusargs("release_timing")) begin
      store_read  = 0;
      atomic_low  = 0;
      atomic_high = 0;
    end
  endfunction

  function void check(int slice, string what, int seen, int low, int high);
    figures = {figures, $sformatf(" %s%0d=%0d", what, slice, seen)};
    if (seen < low || seen > high) begin
      mhn_log::error(
          $sformatf("slice %0d %s: %0d cycles, expected %0d to %0d", slice, what, seen, low, high));
    end
  endfunction

  task read_miss(int slice);
    mhn_store_monitor monitor;
    monitor = monitors[slice];
    monitor.clear();
    read_shared(5, fresh_line(slice));
    env.wait_quiet();
    check(slice, "read_miss_ar", monitor.first_ar() - monitor.first_req(5), ReadMiss, ReadMiss);
  endtask

  task atomic_load(int slice, int node, int release_w, int release_data, string name);
    mhn_store_monitor monitor;
    mhn_store_amo     atomic;
    int               request;
    monitor = monitors[slice];
    monitor.clear();
    atomic = new_atomic(node, fresh_line(slice),
                        describe(REQ_ATOMIC_LOAD, AMO_ADD, 3, 8, edge_value(5, 8)));
    start_atomic(atomic);
    wait_atomic(atomic);
    env.wait_quiet();
    request = monitor.first_req(node);
    check(slice, {name, "_w"}, monitor.first_w() - request, release_w + atomic_low,
          release_w + atomic_high);
    check(slice, {name, "_data"}, monitor.first_dat_out(node, monitor.txn_of_req(node)) - request,
          release_data + atomic_low, release_data + atomic_high);
  endtask

  task writeback(int slice);
    mhn_store_monitor monitor;
    mhn_core_req      handle;
    line_addr_t       line;
    monitor = monitors[slice];
    line    = fresh_line(slice);
    make_owned(Writer, line, 1'b1);
    env.wait_quiet();
    monitor.clear();
    request(Writer, REQ_WRITE_BACK_FULL, line, handle);
    env.wait_quiet();
    check(slice, "writeback_w", monitor.first_w() - monitor.last_dat_in(
          Writer, int'(DAT_COPY_BACK_WR_DATA)), WritebackW + store_read, WritebackW + store_read);
  endtask

  // CompData from the line whose memory data waited for the snoop responses
  task unique_shared(int slice);
    mhn_store_monitor monitor;
    line_addr_t       line;
    int               answered;
    monitor = monitors[slice];
    line    = fresh_line(slice);
    make_shared(line, '{SharerA, SharerB});
    env.wait_quiet();
    monitor.clear();
    env.xbar.add_rule(1'b0, SharerA, HOME_NODE_BASE + slice, int'(RSP_SNP_RESP), AnswerDelay, 1);
    env.xbar.add_rule(1'b0, SharerB, HOME_NODE_BASE + slice, int'(RSP_SNP_RESP), AnswerDelay, 1);
    read_unique(Reader, line);
    env.wait_quiet();
    answered = monitor.last_rsp_in(SharerA, int'(RSP_SNP_RESP));
    if (monitor.last_rsp_in(SharerB, int'(RSP_SNP_RESP)) > answered) begin
      answered = monitor.last_rsp_in(SharerB, int'(RSP_SNP_RESP));
    end
    if (monitor.last_r_taken(monitor.read_id(line)) >= answered) begin
      mhn_log::error($sformatf("slice %0d: the memory data came after the snoop responses", slice));
    end
    check(slice, "unique_data", monitor.first_dat_out(Reader, monitor.txn_of_req(Reader)
          ) - answered, UniqueData + store_read, UniqueData + store_read);
  endtask

  // CompData of a ReadOnce from the owner's snoop data
  task once_owned(int slice);
    mhn_store_monitor monitor;
    mhn_io_req        handle;
    line_addr_t       line;
    int               node;
    monitor = monitors[slice];
    line    = fresh_line(slice);
    node    = NUM_CORES + 2;
    make_owned(Owner, line, 1'b1);
    env.wait_quiet();
    monitor.clear();
    io_request(2, REQ_READ_ONCE, line, handle);
    env.wait_quiet();
    check(slice, "once_data", monitor.first_dat_out(node, monitor.txn_of_req(node)
          ) - monitor.last_dat_in(Owner, int'(DAT_SNP_RESP_DATA)), OnceData + store_read,
          OnceData + store_read);
  endtask

  task run();
    quiet_ports();
    env.cfg.mesh_latency_min  = 1;
    env.cfg.mesh_latency_max  = 1;
    env.cfg.mem_latency_min   = 20;
    env.cfg.mem_latency_max   = 20;
    env.cfg.bresp_latency_min = 2;
    env.cfg.bresp_latency_max = 2;
    start_monitors();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        env.wait_cycles(20);
        read_miss(slice);
        atomic_load(slice, NUM_CORES + 1, AtomicIoW, AtomicIoData, "io_atomic");
        atomic_load(slice, 7, AtomicCoreW, AtomicCoreData, "core_atomic");
        writeback(slice);
        unique_shared(slice);
        once_owned(slice);
      end
    end
    checkpoint();
    env.finish($sformatf(
               "zero-load distances in cycles%s (store read growth %0d, atomic growth %0d to %0d)",
               figures,
               store_read,
               atomic_low,
               atomic_high
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Writes into the buffer while DAT in takes the write port in every cycle
// ----------------------------------------------------------------------------

// Each step holds a writeback, a WriteUniquePtl to a line owned dirty (its
// write data and the owner's snoop data in one of four orders), a ReadUnique
// on SH2 and an atomic whose old line comes from memory, with writebacks and
// a WriteUniqueFull as fillers. Every DAT in flit and both reads are released
// into one window in which DAT in takes a flit in every cycle.
class test_store_contended extends mhn_store_test;
  localparam int Writer = 24;
  localparam int Owner = 25;
  localparam int Reader = 26;
  localparam int SharerA = 27;
  localparam int SharerB = 28;
  localparam int FirstFiller = 29;
  localparam int PartialWriter = 1;
  localparam int AtomicRequester = 2;
  localparam int FullWriter = 3;
  localparam int Steps = 8;

  int steps;
  int beats_met;
  int blocked;
  int orders[4];

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Flits of the messages in a random interleaving that keeps each message's
  // flits in order
  function void interleave(mhn_store_held messages[$], ref mhn_store_held order[$],
                           ref int data_ids[$]);
    int left  [$];
    int total;
    total = 0;
    foreach (messages[index]) begin
      left.push_back(2);
      total += 2;
    end
    order.delete();
    data_ids.delete();
    while (total > 0) begin
      int pick;
      pick = $urandom_range(messages.size() - 1, 0);
      while (left[pick] == 0) pick = (pick + 1) % messages.size();
      order.push_back(messages[pick]);
      data_ids.push_back(2 - left[pick]);
      left[pick]--;
      total--;
    end
  endfunction

  task step(int slice, int mode);
    mhn_store_monitor monitor;
    mhn_store_held    others      [$];
    mhn_store_held    order       [$];
    int               data_ids    [$];
    mhn_store_held    snoop_data;
    mhn_store_held    write_data;
    mhn_store_held    pair        [4];
    int               pair_ids    [4];
    int               places      [$];
    mhn_store_held    answers     [$];
    mhn_core_req      writebacks  [$];
    mhn_core_req      reader;
    mhn_io_req        partial;
    mhn_io_req        full;
    mhn_store_amo     atomic;
    line_addr_t       written;
    line_addr_t       merged;
    line_addr_t       shared;
    line_addr_t       filler_lines[2];
    int unsigned      base;
    int               window;
    int               first_read;
    int               second_read;

    monitor = monitors[slice];
    steps++;
    orders[mode]++;
    written = fresh_line(slice);
    merged  = fresh_line(slice);
    shared  = fresh_line(slice);
    make_owned(Writer, written, 1'b1);
    make_owned(Owner, merged, 1'b1);
    make_shared(shared, '{SharerA, SharerB});
    foreach (filler_lines[index]) begin
      filler_lines[index] = fresh_line(slice);
      make_owned(FirstFiller + index, filler_lines[index], 1'b1);
    end
    env.wait_quiet();
    monitor.clear();

    others.push_back(hold(slice, Writer, int'(DAT_COPY_BACK_WR_DATA)));
    others.push_back(hold(slice, NUM_CORES + AtomicRequester, int'(DAT_NON_COPY_BACK_WR_DATA)));
    others.push_back(hold(slice, FirstFiller, int'(DAT_COPY_BACK_WR_DATA)));
    others.push_back(hold(slice, FirstFiller + 1, int'(DAT_COPY_BACK_WR_DATA)));
    others.push_back(hold(slice, NUM_CORES + FullWriter, int'(DAT_NON_COPY_BACK_WR_DATA)));
    snoop_data = hold(slice, Owner, int'(DAT_SNP_RESP_DATA));
    write_data = hold(slice, NUM_CORES + PartialWriter, int'(DAT_NON_COPY_BACK_WR_DATA));
    answers.push_back(hold(slice, SharerA, int'(RSP_SNP_RESP), 1'b0));
    answers.push_back(hold(slice, SharerB, int'(RSP_SNP_RESP), 1'b0));

    env.mems[slice].hold_reads = 1'b1;
    writebacks.push_back(env.cores[Writer].queue_request(REQ_WRITE_BACK_FULL, written));
    foreach (filler_lines[index]) begin
      writebacks.push_back(env.cores[FirstFiller+index].queue_request(
                           REQ_WRITE_BACK_FULL, filler_lines[index]));
    end
    partial = env.ios[PartialWriter].queue_request(REQ_WRITE_UNIQUE_PTL, merged);
    full = env.ios[FullWriter].queue_request(REQ_WRITE_UNIQUE_FULL, fresh_line(slice));
    reader = env.cores[Reader].queue_request(REQ_READ_UNIQUE, shared);
    atomic = new_atomic(NUM_CORES + AtomicRequester, fresh_line(slice), mhn_amo_ref::random_desc());
    start_atomic(atomic);
    wait_held();
    wait_read(slice, shared);
    wait_read(slice, atomic.line);

    // Snoop data and write data of the partial write in the order of the mode
    case (mode)
      0: begin
        pair     = '{snoop_data, snoop_data, write_data, write_data};
        pair_ids = '{0, 1, 0, 1};
      end
      1: begin
        pair     = '{write_data, write_data, snoop_data, snoop_data};
        pair_ids = '{0, 1, 0, 1};
      end
      2: begin
        pair     = '{snoop_data, write_data, snoop_data, write_data};
        pair_ids = '{0, 0, 1, 1};
      end
      default: begin
        pair     = '{write_data, snoop_data, write_data, snoop_data};
        pair_ids = '{0, 0, 1, 1};
      end
    endcase
    interleave(others, order, data_ids);
    for (int index = 0; index < 4; index++) places.push_back($urandom_range(order.size(), 0));
    places.sort();
    for (int index = 3; index >= 0; index--) begin
      order.insert(places[index], pair[index]);
      data_ids.insert(places[index], pair_ids[index]);
    end
    foreach (order[index]) order[index].slot[data_ids[index]] = index + 1;
    window      = order.size();

    // Both reads inside the window, so their beats meet DAT in flits
    base        = mhn_log::cycle + Lead;
    first_read  = $urandom_range(window / 2, 1);
    second_read = first_read + 2 + $urandom_range(window / 2 - 2, 0);
    if ($urandom_range(1, 0) == 0) begin
      plan_read(slice, shared, first_read, base);
      plan_read(slice, atomic.line, second_read, base);
    end else begin
      plan_read(slice, atomic.line, first_read, base);
      plan_read(slice, shared, second_read, base);
    end
    foreach (answers[index]) answers[index].slot[0] = window + 2 + index;
    release_held(slice, base);
    env.mems[slice].hold_reads = 1'b0;

    foreach (writebacks[index]) env.wait_done(writebacks[index], 4000);
    env.wait_io_done(partial, 4000);
    env.wait_io_done(full, 4000);
    env.wait_done(reader, 4000);
    wait_atomic(atomic);
    env.wait_quiet();
    expect_grant(reader, ST_UC);

    // Every byte of every line against the scoreboard
    env.sb.check_values(env.mems);
    check_memory(slice, written, "writeback");
    check_memory(slice, merged, "partial write");
    check_memory(slice, atomic.line, "atomic");
    foreach (monitor.r_shown[index]) if (monitor.r_shown[index].in_opcode >= 0) beats_met++;
    blocked += monitor.r_blocked;
    if (monitor.dat_in.size() != window) begin
      mhn_log::error(
          $sformatf(
          "slice %0d: %0d DAT in flits, expected %0d", slice, monitor.dat_in.size(), window));
    end else if (monitor.dat_in[window-1].cycle - monitor.dat_in[0].cycle != window - 1) begin
      mhn_log::error($sformatf(
                     "slice %0d: %0d DAT in flits spread over %0d cycles",
                     slice,
                     window,
                     monitor.dat_in[window-1].cycle - monitor.dat_in[0].cycle + 1
                     ));
    end
  endtask

  task run();
    quiet_ports();
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    env.cfg.watchdog_cycles  = 3000;
    start_monitors();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int index = 0; index < Steps; index++) step(slice, index % 4);
    end
    checkpoint();
    env.finish($sformatf(
               "%0d steps (partial-write orders %0d/%0d/%0d/%0d), %0d R beats met a DAT in flit, R held %0d cycles, %0d atomics",
               steps,
               orders[0],
               orders[1],
               orders[2],
               orders[3],
               beats_met,
               blocked,
               atomics
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_store_test_create(string name, mhn_env env);
  test_store_amo_pairs  amo_pairs_test;
  test_store_r_meets_in r_meets_in_test;
  test_store_distances  distances_test;
  test_store_contended  contended_test;
  case (name)
    "store_amo_pairs": begin
      amo_pairs_test = new(env);
      return amo_pairs_test;
    end
    "store_r_meets_in": begin
      r_meets_in_test = new(env);
      return r_meets_in_test;
    end
    "store_distances": begin
      distances_test = new(env);
      return distances_test;
    end
    "store_contended": begin
      contended_test = new(env);
      return contended_test;
    end
    default: return null;
  endcase
endfunction
