// ============================================================================
// mhn_tests_coh.svh  Lost entries, re-installs and purges at the top level
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

class mhn_coh_test extends mhn_ecc_test;

  // Extra mesh delay of a held flit. The test moves its due cycle later.
  localparam int Hold = 1000000;

  int          slice;
  int          lost_seen;
  int          lines_lost;
  int          lines_kept;
  line_addr_t  lost_lines  [$];
  int          failed_offsets[$];

  function new(mhn_env env);
    super.new(env);
    // A sweep reports every failing step, not the first few
    mhn_log::error_stop = 400;
    slice = 0;
    void'($value$plusargs("slice=%d", slice));
  endfunction

  // --------------------------------------------------------------------------
  // Held flits on the mesh
  // --------------------------------------------------------------------------

  function int rsp_packet(int target, int source, rsp_op_e opcode);
    for (int index = 0; index < env.xbar.to_slice_rsp[target].size(); index++) begin
      if (env.xbar.to_slice_rsp[target][index].flit.src_id == node_id_t'(source) &&
          env.xbar.to_slice_rsp[target][index].flit.opcode == opcode) begin
        return index;
      end
    end
    return -1;
  endfunction

  function int req_packet(int target, int source);
    for (int index = 0; index < env.xbar.to_slice_req[target].size(); index++) begin
      if (env.xbar.to_slice_req[target][index].flit.src_id == node_id_t'(source)) return index;
    end
    return -1;
  endfunction

  task wait_rsp_queued(int target, int source, rsp_op_e opcode, output int index);
    int unsigned start;
    start = mhn_log::cycle;
    forever begin
      index = rsp_packet(target, source, opcode);
      if (index >= 0) return;
      if (mhn_log::cycle - start > 5000) begin
        mhn_log::fatal($sformatf("no %s of node %0d on the mesh", opcode.name(), source));
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_req_queued(int target, int source, output int index);
    int unsigned start;
    start = mhn_log::cycle;
    forever begin
      index = req_packet(target, source);
      if (index >= 0) return;
      if (mhn_log::cycle - start > 5000) begin
        mhn_log::fatal($sformatf("no request of node %0d on the mesh", source));
      end
      env.wait_cycles(1);
    end
  endtask

  // Every held CompAck of a node is delivered from the given cycle on
  task release_acks(int target, int source, int unsigned due);
    for (int index = 0; index < env.xbar.to_slice_rsp[target].size(); index++) begin
      if (env.xbar.to_slice_rsp[target][index].flit.src_id == node_id_t'(source) &&
          env.xbar.to_slice_rsp[target][index].flit.opcode == RSP_COMP_ACK) begin
        env.xbar.to_slice_rsp[target][index].due = due;
      end
    end
  endtask

  // A response DBID in the range of the CompAck table
  function bit held_by_entry(int dbid);
    return dbid >= ACK_DBID_BASE && dbid < ACK_DBID_BASE + NUM_ACK;
  endfunction

  // --------------------------------------------------------------------------
  // Errors and their reports
  // --------------------------------------------------------------------------

  task double_error_at(int target, int set, int way);
    coded_entry_t original;
    coded_entry_t corrupted;
    int           first;
    first = random_bit();
    flip_bits(target, set, way, '{first, (first + $urandom_range(ENTRY_W - 1, 1)) % ENTRY_W},
              original, corrupted);
  endtask

  // Lost-entry pulses of the slice since the last call
  task new_reports(int target, output lost_entry_t reports[$]);
    lost_entry_t all[$];
    dir_access.lost_entries(target, all);
    reports.delete();
    for (int index = lost_seen; index < all.size(); index++) reports.push_back(all[index]);
    lost_seen = all.size();
  endtask

  // Waits for the next lost-entry report of the slice, with a limit
  task wait_report(int target, int limit, output lost_entry_t reports[$]);
    int unsigned start;
    start = mhn_log::cycle;
    forever begin
      new_reports(target, reports);
      if (reports.size() != 0 || mhn_log::cycle - start > limit) break;
      env.wait_cycles(1);
    end
    foreach (reports[index]) begin
      mhn_log::info($sformatf(
                    "slice %0d set %0d way %0d lost, lock %0d at the row read, %0d at the report",
                    target,
                    reports[index].set,
                    reports[index].way,
                    reports[index].held_at_read,
                    reports[index].held_at_pulse
                    ));
    end
  endtask

  // A line that no client held at the row read is no longer tracked. Its
  // holders treat that as a machine check and drop their copies.
  function void forget_line(line_addr_t line);
    env.model.line_rec(line).state.set_inv();
    foreach (env.cores[core]) env.cores[core].drop_line(line);
    lost_lines.push_back(line);
  endfunction

  // Interrupt status, log and retire table back to empty
  task clear_errors(int target);
    write_reg(target, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR) | 32'(1 << IRQ_RETIRE_OVF));
    write_reg(target, REG_RETIRE_FREE, 32'((1 << NUM_RETIRE) - 1));
  endtask

  // A ReadUnique of another core must snoop every holder that the model lists
  task take_unique(int core, line_addr_t line);
    mhn_core_req handle;
    request(core, REQ_READ_UNIQUE, line, handle);
    expect_grant(handle, ST_UC);
  endtask

  // Ends one step of a sweep. After a failure the stale copies are dropped,
  // so that the next step starts from a coherent state.
  task end_step(int core, line_addr_t line, int step, int errors_before);
    take_unique(core, line);
    checkpoint();
    if (mhn_log::errors != errors_before) begin
      foreach (env.cores[other]) if (other != core) env.cores[other].drop_line(line);
      failed_offsets.push_back(step);
    end
  endtask

  function void report_failed_steps(string what);
    string listed;
    if (failed_offsets.size() == 0) return;
    listed = "";
    foreach (failed_offsets[index]) listed = {listed, $sformatf(" %0d", failed_offsets[index])};
    mhn_log::error({what, listed});
  endfunction

endclass

// ----------------------------------------------------------------------------
// A lock that drops in each cycle around the row read that loses its way
// ----------------------------------------------------------------------------

// The CompAck of a ReadShared is held on the mesh, so that the line's way
// stays locked by a CompAck entry (a miss streamed from memory) or, with
// +tracker_lock, by the tracker itself (data forwarded by the owner).
// A double error is placed in that way, and a request for another line of
// the set reads the row. The CompAck and that request are then delivered
// with every offset in the sweep. Whatever the offset, a line whose way lock
// was shown when the reporting lookup was accepted, or later, must stay
// tracked, and a line whose lock had gone before is lost.
class test_lock_drop_sweep extends mhn_coh_test;
  localparam int Owner = 10;
  localparam int Reader = 11;
  localparam int Later = 12;
  localparam int Checker = 13;
  localparam int Lead = 12;

  int offset_min;
  int offset_max;
  bit tracker_lock;
  int window_hits;
  int read_held;
  int held_count;
  int free_count;

  function new(mhn_env env);
    super.new(env);
    offset_min = -12;
    offset_max = 4;
    void'($value$plusargs("offset_min=%d", offset_min));
    void'($value$plusargs("offset_max=%d", offset_max));
    tracker_lock = $test$plusargs("tracker_lock");
  endfunction

  task trial(int offset, int set);
    mhn_core_req read;
    mhn_core_req later;
    line_addr_t  line;
    lost_entry_t reports[$];
    int          way;
    int          ack_index;
    int          req_index;
    int unsigned base;
    string       holder;
    int          errors_before;

    errors_before = mhn_log::errors;
    line = fresh_line(slice, set);
    if (tracker_lock) make_owned(Owner, line, 1'b0);
    env.xbar.add_rule(1'b0, Reader, HOME_NODE_BASE + slice, int'(RSP_COMP_ACK), Hold, 1);
    read = env.cores[Reader].queue_request(REQ_READ_SHARED, line);
    env.wait_done(read);
    wait_rsp_queued(slice, Reader, RSP_COMP_ACK, ack_index);
    env.wait_cycles(20);

    find_way(slice, line, way);
    if (way < 0) mhn_log::fatal($sformatf("%s is in no way of set %0d", mhn_addr::str(line), set));
    double_error_at(slice, set, way);

    // The request that reads the row, held until both due cycles are set
    env.xbar.add_rule(1'b0, Later, HOME_NODE_BASE + slice, -1, Hold, 1);
    later = env.cores[Later].queue_request(REQ_READ_SHARED, fresh_line(slice, set));
    wait_req_queued(slice, Later, req_index);
    ack_index = rsp_packet(slice, Reader, RSP_COMP_ACK);
    base = mhn_log::cycle + Lead + (offset < 0 ? -offset : 0);
    env.xbar.to_slice_rsp[slice][ack_index].due = base;
    env.xbar.to_slice_req[slice][req_index].due = base + offset;
    env.wait_done(later);
    env.wait_quiet();

    // The report and the lock that named the way when the row was read
    new_reports(slice, reports);
    if (reports.size() != 1 || reports[0].set != set || reports[0].way != way) begin
      mhn_log::error($sformatf("offset %0d: %0d lost-entry reports, expected one for set %0d way %0d",
                               offset, reports.size(), set, way));
      foreach (reports[index]) begin
        mhn_log::info($sformatf("report set %0d way %0d", reports[index].set, reports[index].way));
      end
    end
    if (reports.size() != 0) begin
      int owner;
      owner = reports[0].held_since_accept;
      if (reports[0].held_at_read >= 0) read_held++;
      if (owner >= 0) held_count++;
      else free_count++;
      holder = owner < 0 ? "no" : (owner >= NUM_TRK ? "CompAck entry" : "tracker");
      if (owner >= 0 && (owner >= NUM_TRK) == tracker_lock) begin
        mhn_log::error($sformatf("offset %0d: way locked by lock %0d, expected a %s", offset, owner,
                                 tracker_lock ? "tracker" : "CompAck entry"));
      end
      if (owner >= 0 && reports[0].held_at_pulse < 0) window_hits++;
      mhn_log::info($sformatf(
                    "offset %0d: %s lock shown %s the reporting lookup was accepted, %s at the row read, %s at the report",
                    offset,
                    holder,
                    owner >= 0 ? "since" : "nowhere since",
                    reports[0].held_at_read >= 0 ? "held" : "free",
                    reports[0].held_at_pulse >= 0 ? "held" : "free"
                    ));
      if (owner < 0) begin
        forget_line(line);
        lines_lost++;
      end else begin
        lines_kept++;
      end
    end
    clear_errors(slice);

    // Every holder still listed by the model must be snooped
    end_step(Checker, line, offset, errors_before);
  endtask

  task run();
    int first_set;
    no_backpressure();
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    boot();
    first_set = 16;
    for (int offset = offset_min; offset <= offset_max; offset++) begin
      trial(offset, first_set + offset - offset_min);
    end
    if (window_hits == 0) begin
      mhn_log::error("no offset dropped the lock between the acceptance of the lookup and the report");
    end
    if (free_count == 0) mhn_log::error("no offset dropped the lock before the lookup was accepted");
    report_failed_steps("offsets that lost a line locked at the row read:");
    env.finish($sformatf(
               "%s lock, offsets %0d to %0d on slice %0d: shown at the acceptance of the lookup or later %0d times (%0d at the row read, %0d gone before the report), never %0d times, %0d lines to keep, %0d lost",
               tracker_lock ? "tracker" : "CompAck entry",
               offset_min,
               offset_max,
               slice,
               held_count,
               read_held,
               window_hits,
               free_count,
               lines_kept,
               lines_lost
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A lost-entry report on each beat of CompData streamed from memory
// ----------------------------------------------------------------------------

// A ReadUnique misses, so its CompData streams from memory and the read
// hands over to a CompAck entry at the last beat. Its CompAck is held. A
// double error is placed in the new way before the data returns, and the
// request that reads the row is timed so that the report falls at every
// cycle from before the first beat to after the last.
class test_stream_lost extends mhn_coh_test;
  localparam int Reader = 14;
  localparam int Later = 15;
  localparam int Checker = 16;
  localparam int MemLatency = 80;

  int offset_min;
  int offset_max;
  int before_first;
  int on_first;
  int between;
  int on_last;
  int after_last;
  int kept_count;

  function new(mhn_env env);
    super.new(env);
    offset_min = -8;
    offset_max = 8;
    stall_between = 3;
    void'($value$plusargs("stall_between=%d", stall_between));
    void'($value$plusargs("offset_min=%d", offset_min));
    void'($value$plusargs("offset_max=%d", offset_max));
  endfunction

  // DAT out beats of CompData to the reader and lost-entry reports, by the
  // clock edge that took them, counted here so that both share one count
  int unsigned tick;
  int unsigned beat_tick  [2];
  int unsigned report_tick;
  int          beats_seen;
  int          reports_known;
  int          stall_between;
  int          stall_left;
  int          handed_over;
  bit          watching;

  task watch_beats();
    lost_entry_t all[$];
    while (watching) begin
      @(posedge env.vifs[slice].clk);
      tick++;
      if (env.vifs[slice].dat_out_valid && env.vifs[slice].dat_out_ready &&
          env.vifs[slice].dat_out_flit.tgt_id == node_id_t'(Reader) &&
          env.vifs[slice].dat_out_flit.opcode == DAT_COMP_DATA && beats_seen < 2) begin
        beat_tick[beats_seen] = tick;
        beats_seen++;
        // DAT out, and so RREADY, held low between the beats
        if (beats_seen == 1 && stall_between > 0) begin
          env.dat_out_hold[slice] = 1'b1;
          stall_left = stall_between;
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) env.dat_out_hold[slice] = 1'b0;
      end
      @(negedge env.vifs[slice].clk);
      dir_access.lost_entries(slice, all);
      if (all.size() > reports_known) begin
        report_tick   = tick;
        reports_known = all.size();
      end
    end
  endtask

  task trial(int offset, int set);
    mhn_core_req read;
    mhn_core_req later;
    line_addr_t  line;
    lost_entry_t reports[$];
    int          way;
    int          req_index;
    int          read_index;
    int unsigned base;
    string       place;
    int          errors_before;

    errors_before = mhn_log::errors;
    line = fresh_line(slice, set);
    env.xbar.add_rule(1'b0, Reader, HOME_NODE_BASE + slice, -1, Hold, 1);
    env.xbar.add_rule(1'b0, Reader, HOME_NODE_BASE + slice, int'(RSP_COMP_ACK), Hold, 1);
    read = env.cores[Reader].queue_request(REQ_READ_UNIQUE, line);
    wait_req_queued(slice, Reader, read_index);
    env.xbar.add_rule(1'b0, Later, HOME_NODE_BASE + slice, -1, Hold, 1);
    later = env.cores[Later].queue_request(REQ_READ_SHARED, fresh_line(slice, set));
    wait_req_queued(slice, Later, req_index);

    // The read enters at base, its data leaves about MemLatency later
    beats_seen = 0;
    base = mhn_log::cycle + 4;
    read_index = req_packet(slice, Reader);
    env.xbar.to_slice_req[slice][read_index].due = base;
    env.wait_cycles(30);
    find_way(slice, line, way);
    if (way < 0) mhn_log::fatal($sformatf("%s is in no way of set %0d", mhn_addr::str(line), set));
    double_error_at(slice, set, way);
    req_index = req_packet(slice, Later);
    env.xbar.to_slice_req[slice][req_index].due = base + MemLatency + offset;
    env.wait_done(read);
    env.wait_done(later);
    // A read that owes a re-install keeps its tracker
    handed_over += held_by_entry(read.dbid);
    release_acks(slice, Reader, mhn_log::cycle);
    env.wait_quiet();

    new_reports(slice, reports);
    if (reports.size() != 1 || reports[0].set != set || reports[0].way != way) begin
      mhn_log::error($sformatf("offset %0d: %0d lost-entry reports, expected one for set %0d way %0d",
                               offset, reports.size(), set, way));
    end
    if (reports.size() != 0) begin
      if (beats_seen == 2) begin
        if (report_tick < beat_tick[0]) begin
          place = "before the first beat";
          before_first++;
        end else if (report_tick == beat_tick[0]) begin
          place = "on the first beat";
          on_first++;
        end else if (report_tick < beat_tick[1]) begin
          place = "between the beats";
          between++;
        end else if (report_tick == beat_tick[1]) begin
          place = "on the last beat";
          on_last++;
        end else begin
          place = "after the last beat";
          after_last++;
        end
      end else begin
        place = "with the beats unseen";
        mhn_log::error($sformatf("offset %0d: %0d CompData beats seen", offset, beats_seen));
      end
      mhn_log::info($sformatf(
                    "offset %0d: report %s (beats %0d and %0d cycles from it), lock %s since the lookup was accepted",
                    offset,
                    place,
                    int'(beat_tick[0]) - int'(report_tick),
                    int'(beat_tick[1]) - int'(report_tick),
                    reports[0].held_since_accept >= 0 ? "held" : "free"
                    ));
      if (reports[0].held_since_accept < 0) forget_line(line);
      else kept_count++;
    end
    clear_errors(slice);
    end_step(Checker, line, offset, errors_before);
  endtask

  task run();
    int first_set;
    no_backpressure();
    env.cfg.mesh_latency_min = 4;
    env.cfg.mesh_latency_max = 4;
    env.cfg.mem_latency_min  = MemLatency;
    env.cfg.mem_latency_max  = MemLatency;
    boot();
    watching = 1'b1;
    fork
      watch_beats();
    join_none
    first_set = 40;
    for (int offset = offset_min; offset <= offset_max; offset++) begin
      trial(offset, first_set + offset - offset_min);
    end
    watching = 1'b0;
    report_failed_steps("offsets that failed:");
    if (on_first == 0 || on_last == 0 || (stall_between > 0 && between == 0)) begin
      mhn_log::error("the reports did not cover each beat of the streamed CompData");
    end
    env.finish($sformatf(
               "DAT out held %0d cycles between the beats, reports before the first beat %0d, on it %0d, between the beats %0d, on the last %0d, after it %0d; %0d lines kept, %0d reads handed over",
               stall_between,
               before_first,
               on_first,
               between,
               on_last,
               after_last,
               kept_count,
               handed_over
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Steps with the victim directory disabled
// ----------------------------------------------------------------------------

class mhn_inplace_test extends mhn_coh_test;
  localparam int FirstFiller = 20;

  int next_filler;

  function new(mhn_env env);
    super.new(env);
    next_filler = FirstFiller;
  endfunction

  // Fresh lines of the set, each owned in UC by a filler core of its own
  // where the fillers allow, until the set holds the given number
  task fill_set(int set, int count, output line_addr_t lines[$]);
    int holders[$][$];
    lines.delete();
    for (int index = 0; index < count; index++) begin
      lines.push_back(fresh_line(slice, set));
      holders.push_back('{next_filler});
      next_filler = next_filler == NUM_CORES - 1 ? FirstFiller : next_filler + 1;
    end
    build_lines(lines, holders);
  endtask

  // Held snoop responses of back-invalidations, delivered from now on
  task release_snoop_responses(int target);
    for (int index = 0; index < env.xbar.to_slice_rsp[target].size(); index++) begin
      if (env.xbar.to_slice_rsp[target][index].flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} &&
          env.xbar.to_slice_rsp[target][index].flit.txn_id >= txn_id_t'(SNP_TXN_BINV_BASE)) begin
        env.xbar.to_slice_rsp[target][index].due = mhn_log::cycle;
      end
    end
  endtask

  function int held_snoop_responses(int target);
    int count;
    count = 0;
    for (int index = 0; index < env.xbar.to_slice_rsp[target].size(); index++) begin
      if (env.xbar.to_slice_rsp[target][index].flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} &&
          env.xbar.to_slice_rsp[target][index].flit.txn_id >= txn_id_t'(SNP_TXN_BINV_BASE)) begin
        count++;
      end
    end
    return count;
  endfunction

  task wait_held_snoop_responses(int target, int count);
    int unsigned start;
    start = mhn_log::cycle;
    while (held_snoop_responses(target) < count) begin
      if (mhn_log::cycle - start > 5000) begin
        mhn_log::fatal($sformatf("%0d of %0d back-invalidation responses held after 5000 cycles",
                                 held_snoop_responses(target), count));
      end
      env.wait_cycles(1);
    end
  endtask

endclass

// ----------------------------------------------------------------------------
// A CompAck entry's re-install answered PARK
// ----------------------------------------------------------------------------

// With the victim directory disabled, every way of a set is locked by a
// read whose CompAck is held on the mesh. One of those ways is lost. Its
// CompAck entry's re-install finds no free way and no way that an in-place
// back-invalidation may take, so it is answered PARK, and it must not be
// sent again before a wake event. The bound checker mhn_coh_chk asserts
// that. One CompAck is let in after a while, which is the wake event.
class test_ack_reinstall_park extends mhn_inplace_test;
  localparam int FirstReader = 20;
  localparam int Later = 12;
  localparam int Checker = 13;
  localparam int ParkHold = 300;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines    [$];
    mhn_core_req reads    [$];
    mhn_core_req later;
    int          set;
    int          way;
    int          ack_parks;
    int          trk_parks;
    int          waits;
    int          handed;
    lost_entry_t reports  [$];
    int          errors_before;
    bit   [31:0] overflow;
    bit   [31:0] other;
    no_backpressure();
    boot();
    set_victim_enable(slice, 1'b0);
    set = 100 % NUM_SETS;

    // Every way of the set locked by a read whose CompAck is held
    for (int index = 0; index < NUM_WAYS; index++) begin
      lines.push_back(fresh_line(slice, set));
      env.xbar.add_rule(1'b0, FirstReader + index, HOME_NODE_BASE + slice, int'(RSP_COMP_ACK),
                        Hold, 1);
      reads.push_back(env.cores[FirstReader+index].queue_request(REQ_READ_SHARED, lines[index]));
    end
    handed = 0;
    foreach (reads[index]) begin
      env.wait_done(reads[index]);
      handed += held_by_entry(reads[index].dbid);
    end
    if (!held_by_entry(reads[0].dbid)) begin
      mhn_log::error($sformatf("read of %s not handed to a CompAck entry (DBID %0d)",
                               mhn_addr::str(lines[0]), reads[0].dbid));
    end
    env.wait_cycles(20);

    // The loss, reported by a miss of the same set, which parks as well
    errors_before = mhn_log::errors;
    find_way(slice, lines[0], way);
    if (way < 0) begin
      mhn_log::fatal($sformatf("%s is in no way of set %0d", mhn_addr::str(lines[0]), set));
    end
    double_error_at(slice, set, way);
    later = env.cores[Later].queue_request(REQ_READ_SHARED, fresh_line(slice, set));
    wait_report(slice, 2000, reports);
    if (reports.size() != 1 || reports[0].way != way || reports[0].held_at_read < NUM_TRK) begin
      mhn_log::error($sformatf("%0d lost-entry reports, expected one for way %0d held by an entry",
                               reports.size(), way));
    end
    env.wait_cycles(ParkHold);

    // One lock drops, which wakes the parked re-install and the miss
    release_acks(slice, FirstReader + NUM_WAYS - 1, mhn_log::cycle);
    env.wait_cycles(ParkHold);
    for (int index = 1; index < NUM_WAYS - 1; index++) begin
      release_acks(slice, FirstReader + index, mhn_log::cycle);
    end
    env.wait_done(later);
    release_acks(slice, FirstReader, mhn_log::cycle);
    env.wait_quiet();
    dir_access.reinstall_holds(slice, ack_parks, trk_parks, waits);
    if (ack_parks == 0) mhn_log::error("no re-install of a CompAck entry was answered PARK");
    check_binv_counters(slice, overflow, other);
    clear_errors(slice);
    end_step(Checker, lines[0], 0, errors_before);
    env.finish($sformatf(
               "%0d of %0d reads handed over, re-installs answered PARK: %0d of CompAck entries, %0d of trackers; WAIT %0d; back-invalidations in place %0d",
               handed,
               NUM_WAYS,
               ack_parks,
               trk_parks,
               waits,
               other
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// An owner whose kept way is lost before it writes
// ----------------------------------------------------------------------------

// With the victim directory disabled, a miss in a full set starts an
// in-place back-invalidation and parks as its owner. A double error is
// placed in the drained way while its snoop response waits on the mesh, so
// that the way is found uncorrectable when it is cleared and kept for the
// owner, before the owner has written anything. The owner must complete, the
// retired way must stay INV, and every line must stay tracked.
class test_owner_kept_way_lost extends mhn_inplace_test;
  localparam int Miss = 11;
  localparam int Checker = 13;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines   [$];
    line_addr_t  line;
    line_addr_t  drained;
    mhn_core_req miss;
    lost_entry_t reports [$];
    int          set;
    int          way;
    int          miss_way;
    int          index;
    int          owner_core;
    bit   [31:0] value;
    no_backpressure();
    env.cfg.cache_lines = 16;
    boot();
    set_victim_enable(slice, 1'b0);
    set = 200 % NUM_SETS;
    fill_set(set, NUM_WAYS, lines);

    // The miss parks as owner of an in-place back-invalidation
    env.xbar.add_rule(1'b0, -1, HOME_NODE_BASE + slice, int'(RSP_SNP_RESP), Hold, 1);
    line = fresh_line(slice, set);
    miss = env.cores[Miss].queue_request(REQ_READ_UNIQUE, line);
    wait_held_snoop_responses(slice, 1);
    index = -1;
    for (int position = 0; position < env.xbar.to_slice_rsp[slice].size(); position++) begin
      if (env.xbar.to_slice_rsp[slice][position].flit.opcode == RSP_SNP_RESP) index = position;
    end
    owner_core = int'(env.xbar.to_slice_rsp[slice][index].flit.src_id);
    // The fillers of the set are cores FirstFiller up, one line each
    if (owner_core < FirstFiller || owner_core >= FirstFiller + NUM_WAYS) begin
      mhn_log::fatal($sformatf("back-invalidation snooped core %0d, no filler of set %0d",
                               owner_core, set));
    end
    drained = lines[owner_core-FirstFiller];
    find_way(slice, drained, way);
    if (way < 0) begin
      show_set(slice, set);
      mhn_log::fatal($sformatf("drained line %s of core %0d in no way", mhn_addr::str(drained),
                               owner_core));
    end
    env.wait_cycles(10);
    double_error_at(slice, set, way);
    env.wait_cycles(10);
    release_snoop_responses(slice);
    env.wait_done(miss);
    env.wait_quiet();

    // The drained way was lost while kept for the owner
    new_reports(slice, reports);
    if (reports.size() == 0 || reports[0].way != way) begin
      mhn_log::error($sformatf("%0d lost-entry reports, expected one for way %0d of set %0d",
                               reports.size(), way, set));
    end else begin
      mhn_log::info($sformatf(
                    "way %0d of set %0d reported lost, lock %0d at the row read and %0d at the report",
                    way,
                    set,
                    reports[0].held_at_read,
                    reports[0].held_at_pulse
                    ));
    end
    find_way(slice, line, miss_way);
    read_reg(slice, REG_RETIRE0, value);
    if (value[31] && value[3:0] == 4'(way) && miss_way == way) begin
      mhn_log::error($sformatf("%s placed in retired way %0d of set %0d", mhn_addr::str(line), way,
                               set));
    end
    checkpoint();
    clear_errors(slice);
    take_unique(Checker, line);
    env.finish($sformatf(
               "owner kept way %0d of set %0d lost before its write, line placed in way %0d",
               way,
               set,
               miss_way
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A purge crossing a held CompAck, then the entry's way is lost
// ----------------------------------------------------------------------------

// A CompAck entry holds the state that its read wrote, which lists a core
// that is then purged (a sharer, or with +purge_reader the reader itself).
// After the purge completes, the entry's way is lost and re-installed. The
// purged core must never be listed or snooped again.
class test_purge_held_ack_lost extends mhn_coh_test;
  localparam int Sharer = 9;
  localparam int Other = 12;
  localparam int Reader = 11;
  localparam int Later = 14;
  localparam int Checker = 13;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req read;
    mhn_core_req later;
    lost_entry_t reports [$];
    bit   [31:0] status;
    int unsigned start;
    int          set;
    int          way;
    int          purged;
    int          listing;
    bit          purge_reader;
    purge_reader = $test$plusargs("purge_reader");
    purged = purge_reader ? Reader : Sharer;
    no_backpressure();
    boot();
    set = 300 % NUM_SETS;

    // SH2, then a third reader whose data streams from memory
    line = fresh_line(slice, set);
    make_shared(line, '{Sharer, Other});
    env.xbar.add_rule(1'b0, Reader, HOME_NODE_BASE + slice, int'(RSP_COMP_ACK), Hold, 1);
    read = env.cores[Reader].queue_request(REQ_READ_SHARED, line);
    env.wait_done(read);
    if (!held_by_entry(read.dbid)) begin
      mhn_log::error($sformatf("read of %s not handed to a CompAck entry (DBID %0d)",
                               mhn_addr::str(line), read.dbid));
    end
    mhn_log::info($sformatf("%s held by a CompAck entry as %s", mhn_addr::str(line),
                            env.model.state_of(line).str()));

    // The core drops its copy, goes offline and is purged
    env.cores[purged].drop_line(line);
    mark_offline(purged);
    write_reg(slice, REG_PURGE_TARGET, purged);
    write_reg(slice, REG_CTRL, 32'h3);
    start = mhn_log::cycle;
    do begin
      read_reg(slice, REG_STATUS, status);
      if (mhn_log::cycle - start > 30000) mhn_log::fatal("purge busy after 30000 cycles");
    end while (status[1]);
    env.model.apply_purge(slice, purged);
    count_listing(slice, purged, "after the purge", listing);

    // The entry's way is lost and re-installed while the CompAck is held
    find_way(slice, line, way);
    if (way < 0) mhn_log::fatal($sformatf("%s is in no way of set %0d", mhn_addr::str(line), set));
    double_error_at(slice, set, way);
    later = env.cores[Later].queue_request(REQ_READ_SHARED, fresh_line(slice, set));
    env.wait_done(later);
    env.wait_cycles(50);
    new_reports(slice, reports);
    if (reports.size() != 1 || reports[0].held_at_read < NUM_TRK) begin
      mhn_log::error($sformatf("%0d lost-entry reports, expected one for a way held by an entry",
                               reports.size()));
    end
    count_listing(slice, purged, "after the re-install", listing);
    release_acks(slice, Reader, mhn_log::cycle);
    env.wait_quiet();
    count_listing(slice, purged, "after the CompAck", listing);
    clear_errors(slice);

    // A ReadUnique must snoop the remaining holders and never the purged core
    take_unique(Checker, line);
    checkpoint();
    count_listing(slice, purged, "at the end", listing);
    env.finish($sformatf("purge of core %0d across a held CompAck of %s, then way %0d lost",
                         purged, mhn_addr::str(line), way));
  endtask
endclass

// ----------------------------------------------------------------------------
// Byte strobes on RETIRE_FREE
// ----------------------------------------------------------------------------

// Two ways of a set are lost in one row read and fill retire entries 0 and
// 1. Writes to RETIRE_FREE free an entry only when PSTRB[0] is set, whatever
// the data in the other bytes.
class test_retire_free_strobes extends mhn_coh_test;
  localparam int FirstHolder = 20;
  localparam int Reader = 12;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task expect_retired(bit [NUM_RETIRE-1:0] expected, string when);
    bit [31:0] value;
    for (int entry = 0; entry < NUM_RETIRE; entry++) begin
      read_reg(slice, REG_RETIRE0 + 12'(4 * entry), value);
      if (value[31] != expected[entry]) begin
        mhn_log::error($sformatf("%s: RETIRE%0d valid %0d, expected %0d", when, entry, value[31],
                                 expected[entry]));
      end
    end
  endtask

  task run();
    line_addr_t  lines  [$];
    int          holders[$] [$];
    int          ways   [$];
    lost_entry_t reports[$];
    mhn_core_req handle;
    int          set;
    no_backpressure();
    boot();
    set = 500 % NUM_SETS;
    for (int index = 0; index < 2; index++) begin
      lines.push_back(fresh_line(slice, set));
      holders.push_back('{FirstHolder + index});
    end
    build_lines(lines, holders);

    // Locks and the watch after them are gone, so that both lines are lost
    env.wait_cycles(50);
    foreach (lines[index]) begin
      int way;
      find_way(slice, lines[index], way);
      if (way < 0) mhn_log::fatal($sformatf("%s in no way", mhn_addr::str(lines[index])));
      ways.push_back(way);
      double_error_at(slice, set, way);
    end

    // One read of the row loses both ways, and the lines are forgotten
    request(Reader, REQ_READ_SHARED, fresh_line(slice, set), handle);
    wait_report(slice, 200, reports);
    env.wait_cycles(20);
    foreach (lines[index]) forget_line(lines[index]);
    expect_retired(8'h03, "after the loss");

    // Strobes without byte 0 free nothing, byte 0 alone frees
    write_strobed(REG_RETIRE_FREE, 32'hffff_ffff, 4'b1110);
    expect_retired(8'h03, "after a write without PSTRB[0]");
    write_strobed(REG_RETIRE_FREE, 32'h0000_0302, 4'b0001);
    expect_retired(8'h01, "after freeing entry 1 with PSTRB[0]");
    write_strobed(REG_RETIRE_FREE, 32'h0101_0100, 4'b1111);
    expect_retired(8'h01, "after a write of 0 to bit 0");
    write_strobed(REG_RETIRE_FREE, 32'hff00_0001, 4'b1001);
    expect_retired(8'h00, "after freeing entry 0");
    write_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    env.finish($sformatf("ways %0d and %0d of set %0d retired and freed through byte strobes",
                         ways[0], ways[1], set));
  endtask

  task write_strobed(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
    env.apbs[slice].write_strobed(addr, data, strobe);
  endtask
endclass

// ----------------------------------------------------------------------------
// Victim directory overflow counted in the full build
// ----------------------------------------------------------------------------

// Sets past their ways demote one line per extra miss until every victim
// entry is valid. The next demotion back-invalidates a victim entry, which
// CNT_BINV_OVF counts. Any write clears the counter.
class test_binv_ovf_count extends mhn_coh_test;
  localparam int FirstHolder = 20;
  localparam int Extra = 2;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t lines  [$];
    int         holders[$] [$];
    int         sets;
    int         extra_per_set;
    int         holder;
    bit  [31:0] overflow;
    bit  [31:0] other;
    bit  [31:0] value;
    no_backpressure();
    env.cfg.cache_lines = 32;
    boot();

    // NUM_VIC plus Extra demotions spread over enough sets
    extra_per_set = NUM_WAYS - 3;
    sets = (NUM_VIC + Extra + extra_per_set - 1) / extra_per_set;
    holder = FirstHolder;
    for (int set = 0; set < sets; set++) begin
      for (int index = 0; index < NUM_WAYS + extra_per_set; index++) begin
        lines.push_back(fresh_line(slice, 600 % NUM_SETS + set));
        holders.push_back('{holder});
        holder = holder == NUM_CORES - 1 ? FirstHolder : holder + 1;
      end
    end
    build_lines(lines, holders);
    env.wait_quiet();

    check_binv_counters(slice, overflow, other);
    if (overflow < Extra) begin
      mhn_log::error($sformatf("CNT_BINV_OVF %0d after %0d demotions into %0d victim entries",
                               overflow, sets * extra_per_set, NUM_VIC));
    end
    if (other != 0) mhn_log::error($sformatf("CNT_BINV_OTHER %0d with the victim directory on", other));
    write_reg(slice, REG_CNT_BINV_OVF, 32'h0);
    read_reg(slice, REG_CNT_BINV_OVF, value);
    if (value != 0) mhn_log::error($sformatf("CNT_BINV_OVF reads %0d after a write", value));
    checkpoint();
    env.finish($sformatf("%0d demotions into %0d victim entries, CNT_BINV_OVF %0d",
                         sets * extra_per_set, NUM_VIC, overflow));
  endtask
endclass

// ----------------------------------------------------------------------------
// A purge that leaves a locked victim entry INV
// ----------------------------------------------------------------------------

// Every way of a set is locked by a read whose CompAck is held, so a miss of
// the target core has no eligible way and is placed in a victim entry, which
// its own held CompAck keeps locked. The target goes offline and is purged,
// which leaves that entry INV under the lock. The purged core must not be
// listed, the entry must be reusable once the lock drops, and every line
// must stay tracked.
class test_purge_victim_locked extends mhn_ecc_test;
  localparam int FirstReader = 20;
  localparam int Target = 9;
  localparam int Prober = 12;
  localparam int Checker = 13;
  localparam int Hold = 1000000;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task find_victim(line_addr_t line, output int found, output vic_entry_t entry);
    found = -1;
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_entry_t candidate;
      dir_access.read_victim(0, index, candidate);
      if (candidate.vstate != VIC_FREE && mhn_scoreboard::victim_line(candidate.line, 0) == line) begin
        found = index;
        entry = candidate;
      end
    end
  endtask

  task release_acks(int source);
    for (int index = 0; index < env.xbar.to_slice_rsp[0].size(); index++) begin
      if (env.xbar.to_slice_rsp[0][index].flit.src_id == node_id_t'(source) &&
          env.xbar.to_slice_rsp[0][index].flit.opcode == RSP_COMP_ACK) begin
        env.xbar.to_slice_rsp[0][index].due = mhn_log::cycle;
      end
    end
  endtask

  task run();
    line_addr_t  lines   [$];
    mhn_core_req reads   [$];
    mhn_core_req read;
    line_addr_t  line;
    vic_entry_t  entry;
    vic_entry_t  after;
    bit   [31:0] status;
    int unsigned start;
    int          index;
    int          index_after;
    int          listing;
    int          set;
    no_backpressure();
    boot();
    set = 700 % NUM_SETS;

    for (int reader = 0; reader < NUM_WAYS; reader++) begin
      lines.push_back(fresh_line(0, set));
      env.xbar.add_rule(1'b0, FirstReader + reader, HOME_NODE_BASE, int'(RSP_COMP_ACK), Hold, 1);
      reads.push_back(env.cores[FirstReader+reader].queue_request(REQ_READ_SHARED, lines[reader]));
    end
    foreach (reads[position]) env.wait_done(reads[position]);

    // The target's miss lands in a victim entry, its CompAck held
    line = fresh_line(0, set);
    env.xbar.add_rule(1'b0, Target, HOME_NODE_BASE, int'(RSP_COMP_ACK), Hold, 1);
    read = env.cores[Target].queue_request(REQ_READ_UNIQUE, line);
    env.wait_done(read);
    expect_grant(read, ST_UC);
    env.wait_cycles(20);
    find_victim(line, index, entry);
    if (index < 0) begin
      show_set(0, set);
      mhn_log::fatal($sformatf("%s of core %0d in no victim entry", mhn_addr::str(line), Target));
    end

    // Silent drop, offline and purge with the entry still locked
    env.cores[Target].drop_line(line);
    mark_offline(Target);
    write_reg(0, REG_PURGE_TARGET, Target);
    write_reg(0, REG_CTRL, 32'h3);
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 30000) mhn_log::fatal("purge busy after 30000 cycles");
    end while (status[1]);
    env.model.apply_purge(0, Target);
    dir_access.read_victim(0, index, after);
    mhn_log::info($sformatf("victim entry %0d of %s: state %0d format %0d before, %0d format %0d after the purge",
                            index, mhn_addr::str(line), entry.vstate, entry.fmt, after.vstate, after.fmt));
    if (after.vstate == VIC_VALID && after.fmt != FMT_INV) begin
      mhn_dir_entry decoded;
      decoded = mhn_scoreboard::decode(after.fmt, after.sharers);
      if (decoded.lists(Target)) mhn_log::error($sformatf("victim entry %0d lists core %0d after the purge", index, Target));
    end
    count_listing(0, Target, "after the purge", listing);

    // The locks drop, then a probe of the set and a ReadUnique of the line
    release_acks(Target);
    for (int reader = 0; reader < NUM_WAYS; reader++) release_acks(FirstReader + reader);
    env.wait_quiet();
    find_victim(line, index_after, after);
    if (index_after >= 0 && after.fmt != FMT_INV) begin
      mhn_log::info($sformatf("%s still in victim entry %0d after the CompAcks", mhn_addr::str(line),
                              index_after));
    end
    begin
      mhn_core_req probe;
      request(Prober, REQ_READ_UNIQUE, fresh_line(0, set), probe);
      expect_grant(probe, ST_UC);
    end
    begin
      mhn_core_req take;
      request(Checker, REQ_READ_UNIQUE, line, take);
      expect_grant(take, ST_UC);
    end
    checkpoint();
    count_listing(0, Target, "at the end", listing);
    env.finish($sformatf("purge of core %0d with its victim entry %0d locked", Target, index));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_coh_test_create(string name, mhn_env env);
  test_lock_drop_sweep lock_drop_test;
  test_stream_lost     stream_test;
  test_ack_reinstall_park  park_test;
  test_owner_kept_way_lost owner_test;
  test_purge_held_ack_lost purge_test;
  test_retire_free_strobes strobe_test;
  test_binv_ovf_count      ovf_test;
  test_purge_victim_locked victim_test;
  case (name)
    "lock_drop_sweep": begin
      lock_drop_test = new(env);
      return lock_drop_test;
    end
    "stream_lost": begin
      stream_test = new(env);
      return stream_test;
    end
    "ack_reinstall_park": begin
      park_test = new(env);
      return park_test;
    end
    "owner_kept_way_lost": begin
      owner_test = new(env);
      return owner_test;
    end
    "purge_held_ack_lost": begin
      purge_test = new(env);
      return purge_test;
    end
    "retire_free_strobes": begin
      strobe_test = new(env);
      return strobe_test;
    end
    "binv_ovf_count": begin
      ovf_test = new(env);
      return ovf_test;
    end
    "purge_victim_locked": begin
      victim_test = new(env);
      return victim_test;
    end
    default: return null;
  endcase
endfunction
