// ============================================================================
// mhn_tests_datpath.svh  Data path, snoop engine and offline-core tests
// ============================================================================

// ----------------------------------------------------------------------------
// DAT out held while a streamed read hands over to its CompAck entry
// ----------------------------------------------------------------------------

// The hold starts before the first R beat is taken, or in the cycle after it,
// so that it covers the hand-over at the last beat. A read of another line is
// started during the hold, and its beats must queue behind the held ones
// without RREADY taking more than the skid buffer holds.
class test_stream_hold_handover extends mhn_test;
  localparam int Reader = 3;
  localparam int Other = 20;
  localparam int Follower = 11;
  localparam int HoldCycles = 150;
  localparam int FirstOffset = -1;
  localparam int LastOffset = 0;

  int handed_over;
  int rounds;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task wait_beats(int unsigned target, int limit, string what);
    int unsigned start;
    start = mhn_log::cycle;
    while (env.mems[0].r_beats_taken < target) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > limit) begin
        mhn_log::error($sformatf("%s: %0d R beats short after %0d cycles", what,
                                 target - env.mems[0].r_beats_taken, limit));
        return;
      end
    end
  endtask

  task one_round(int offset);
    line_addr_t  line;
    mhn_core_req reader;
    mhn_core_req other;
    mhn_core_req follower;
    int unsigned beats_before;
    line = fresh_line(0);

    // Both beats of the read wait in memory until the hold is set up
    env.mems[0].hold_reads = 1'b1;
    reader = env.cores[Reader].queue_request(REQ_READ_SHARED, line);
    env.wait_cycles(40);
    beats_before = env.mems[0].r_beats_taken;
    if (offset < 0) env.dat_out_hold[0] = 1'b1;
    env.mems[0].hold_reads = 1'b0;
    wait_beats(beats_before + 1, 200, "first beat");
    if (offset >= 0) begin
      env.wait_cycles(offset);
      env.dat_out_hold[0] = 1'b1;
    end

    // The last beat is taken, and the tracker hands over, while DAT out is held
    wait_beats(beats_before + 2, 20, $sformatf("offset %0d, last beat under hold", offset));
    other = env.cores[Other].queue_request(REQ_READ_SHARED, fresh_line(0));
    env.wait_cycles(HoldCycles);
    if (reader.done) begin
      mhn_log::error($sformatf("offset %0d: the read completed while DAT out was held", offset));
    end
    if (env.vifs[0].rvalid === 1'b1 && env.vifs[0].rready !== 1'b0) begin
      mhn_log::error($sformatf("offset %0d: RREADY high with the skid buffer full", offset));
    end
    if (env.mems[0].r_beats_taken > beats_before + 3) begin
      mhn_log::error($sformatf("offset %0d: %0d R beats taken while DAT out was held", offset,
                               env.mems[0].r_beats_taken - beats_before));
    end
    env.dat_out_hold[0] = 1'b0;

    env.wait_done(reader);
    env.wait_done(other);
    expect_grant(reader, ST_UC);
    expect_grant(other, ST_UC);
    if (dbid_in_table(reader.dbid)) handed_over++;
    else mhn_log::error($sformatf("offset %0d: the read carried DBID %0d", offset, reader.dbid));

    // The next request to the line sees the line that the hand-over kept
    request(Follower, REQ_READ_UNIQUE, line, follower);
    expect_grant(follower, ST_UC, Reader);
    rounds++;
  endtask

  task run();
    no_backpressure();
    boot();
    handed_over = 0;
    rounds      = 0;
    for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
      one_round(offset);
    end
    checkpoint();
    env.finish($sformatf("DAT out held at the hand-over: %0d of %0d streamed reads handed over",
                         handed_over, rounds));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_datpath_test_create(string name, mhn_env env);
  test_stream_hold_handover stream_hold_test;
  case (name)
    "stream_hold_handover": begin
      stream_hold_test = new(env);
      return stream_hold_test;
    end
    default: return null;
  endcase
endfunction
