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
// with every offset in the sweep. Whatever the offset, a line whose way was
// locked when the row was read must stay tracked.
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
  int read_free;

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
      if (reports[0].held_at_read >= 0) read_held++;
      else read_free++;
      holder = reports[0].held_at_read < 0 ? "no" : (reports[0].held_at_read >= NUM_TRK ?
                                                      "CompAck entry" : "tracker");
      if (reports[0].held_at_read >= 0 && (reports[0].held_at_read >= NUM_TRK) == tracker_lock) begin
        mhn_log::error($sformatf("offset %0d: way locked by lock %0d, expected a %s", offset,
                                 reports[0].held_at_read, tracker_lock ? "tracker" : "CompAck entry"));
      end
      if (reports[0].held_at_read >= 0 && reports[0].held_at_pulse < 0) window_hits++;
      mhn_log::info($sformatf(
                    "offset %0d: %s lock %s at the row read, %s at the report",
                    offset,
                    holder,
                    reports[0].held_at_read >= 0 ? "held" : "free",
                    reports[0].held_at_pulse >= 0 ? "held" : "free"
                    ));
      if (reports[0].held_at_read < 0) begin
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
      mhn_log::error("no offset dropped the lock between the row read and the report");
    end
    if (read_free == 0) mhn_log::error("no offset dropped the lock before the row read");
    report_failed_steps("offsets that lost a line locked at the row read:");
    env.finish($sformatf(
               "%s lock, offsets %0d to %0d on slice %0d: held at the row read %0d times (%0d dropped before the report), free %0d times, %0d lines to keep, %0d lost",
               tracker_lock ? "tracker" : "CompAck entry",
               offset_min,
               offset_max,
               slice,
               read_held,
               window_hits,
               read_free,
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
          env.dat_out_held[slice] = 1'b1;
          stall_left = stall_between;
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) env.dat_out_held[slice] = 1'b0;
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
                    "offset %0d: report %s (beats %0d and %0d cycles from it), lock %s at the row read",
                    offset,
                    place,
                    int'(beat_tick[0]) - int'(report_tick),
                    int'(beat_tick[1]) - int'(report_tick),
                    reports[0].held_at_read >= 0 ? "held" : "free"
                    ));
      if (reports[0].held_at_read < 0) forget_line(line);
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
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_coh_test_create(string name, mhn_env env);
  test_lock_drop_sweep lock_drop_test;
  test_stream_lost     stream_test;
  case (name)
    "lock_drop_sweep": begin
      lock_drop_test = new(env);
      return lock_drop_test;
    end
    "stream_lost": begin
      stream_test = new(env);
      return stream_test;
    end
    default: return null;
  endcase
endfunction
