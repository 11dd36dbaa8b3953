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
// Unexpected snoop data and an unexpected snoop response found together
// ----------------------------------------------------------------------------

// A ReadOnce snoops the owner, whose answer is held back on the mesh. A stray
// SnpResp from a core that was not snooped counts as the answer,
// and the memory read that follows is held, so the buffer line stays reserved
// for snoop data with no snoop outstanding. Each round then sends stray snoop
// data and a stray SnpResp a few cycles apart, so that in one round they are
// found in the same cycle. Every round must count both, and UNEXP_INFO must
// hold the real source of whichever it logs.
class test_unexp_snoop_together extends mhn_test;
  localparam int Owner = 5;
  localparam int StrayResponder = 40;
  localparam int DataSource = 41;
  localparam int RspSource = 42;
  localparam int OwnerDelay = 3000;
  localparam int Rounds = 8;

  function new(mhn_env env);
    super.new(env);
  endfunction

  function rsp_flit_t stray_rsp(int source, int txn);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    flit.src_id = node_id_t'(source);
    flit.txn_id = txn_id_t'(txn);
    flit.opcode = RSP_SNP_RESP;
    flit.resp   = ST_I;
    return flit;
  endfunction

  function void stray_data(int source, int txn, line_data_t data);
    dat_flit_t flit;
    for (int beat = 0; beat < 2; beat++) begin
      flit            = '0;
      flit.tgt_id     = node_id_t'(HOME_NODE_BASE);
      flit.src_id     = node_id_t'(source);
      flit.txn_id     = txn_id_t'(txn);
      flit.opcode     = DAT_SNP_RESP_DATA;
      flit.resp       = ST_I;
      flit.pass_dirty = 1'b0;
      flit.data_id    = beat[0];
      flit.be         = '1;
      flit.data       = data[beat*256+:256];
      env.xbar.inject_dat(0, flit);
    end
  endfunction

  task run();
    line_addr_t  line;
    line_data_t  data;
    mhn_core_req owner_read;
    mhn_io_req   reader;
    int          txn;
    int unsigned start;
    bit [31:0]   count_before;
    bit [31:0]   count_after;
    bit [31:0]   info;
    int          rsp_logged;
    int          dat_logged;
    bit          dat_seen;
    no_backpressure();
    boot();
    line = fresh_line(0);
    request(Owner, REQ_READ_UNIQUE, line, owner_read);
    expect_grant(owner_read, ST_UC);
    data = env.mems[0].peek(line);

    // The owner's SnpRespData waits on the mesh, and memory holds its reads
    env.xbar.add_rule(1'b1, Owner, HOME_NODE_BASE, int'(DAT_SNP_RESP_DATA), OwnerDelay, 2);
    env.mems[0].hold_reads = 1'b1;
    reader = env.ios[0].queue_request(REQ_READ_ONCE, line);
    txn = -1;
    start = mhn_log::cycle;
    while (txn < 0) begin
      foreach (env.xbar.to_core_snp[index]) begin
        if (env.xbar.to_core_snp[index].flit.tgt_id == node_id_t'(Owner)) begin
          txn = int'(env.xbar.to_core_snp[index].flit.txn_id);
        end
      end
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 2000) mhn_log::fatal("the owner was never snooped");
    end
    env.model.strays_expected = 1'b1;
    env.xbar.inject_rsp(0, stray_rsp(StrayResponder, txn));
    env.wait_cycles(40);

    rsp_logged = 0;
    dat_logged = 0;
    dat_seen   = 1'b0;
    for (int round = 0; round < Rounds; round++) begin
      write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
      read_reg(0, REG_UNEXP_COUNT, count_before);
      stray_data(DataSource, txn, data);
      env.wait_cycles(round);
      env.xbar.inject_rsp(0, stray_rsp(RspSource, txn));
      env.wait_cycles(30);
      read_reg(0, REG_UNEXP_COUNT, count_after);
      read_reg(0, REG_UNEXP_INFO, info);
      mhn_log::info($sformatf("round %0d: UNEXP_COUNT +%0d, UNEXP_INFO %08h", round,
                              count_after - count_before, info));
      if (count_after - count_before != 2) begin
        mhn_log::error($sformatf("round %0d: UNEXP_COUNT rose by %0d, expected 2", round,
                                 count_after - count_before));
      end
      if (!info[31]) begin
        mhn_log::error($sformatf("round %0d: UNEXP_INFO not valid", round));
      end else if (info[30]) begin
        dat_logged++;
        dat_seen = 1'b1;
        if (info[14:8] != 7'(DataSource) || info[23:16] != 8'(txn) ||
            info[27:24] != 4'(DAT_SNP_RESP_DATA)) begin
          mhn_log::error($sformatf("round %0d: UNEXP_INFO %08h for snoop data from %0d", round,
                                   info, DataSource));
        end
      end else begin
        rsp_logged++;
        if (dat_seen) begin
          mhn_log::error($sformatf("round %0d: the later RSP logged after snoop data was", round));
        end
        if (info[14:8] != 7'(RspSource) || info[23:16] != 8'(txn) ||
            info[27:24] != 4'(RSP_SNP_RESP)) begin
          mhn_log::error($sformatf("round %0d: UNEXP_INFO %08h for a SnpResp from %0d", round,
                                   info, RspSource));
        end
      end
    end
    if (rsp_logged == 0 || dat_logged == 0) begin
      mhn_log::error($sformatf("the rounds logged %0d responses and %0d snoop data, expected both",
                               rsp_logged, dat_logged));
    end

    // The owner's own answer is late and counted as well, then the read ends
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    read_reg(0, REG_UNEXP_COUNT, count_before);
    env.mems[0].hold_reads = 1'b0;
    env.wait_io_done(reader, 2 * OwnerDelay);
    env.wait_quiet();
    read_reg(0, REG_UNEXP_COUNT, count_after);
    read_reg(0, REG_UNEXP_INFO, info);
    if (count_after - count_before != 2 || !info[31] || info[14:8] != 7'(Owner)) begin
      mhn_log::error($sformatf("late owner data: UNEXP_COUNT rose by %0d, UNEXP_INFO %08h",
                               count_after - count_before, info));
    end
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_UNEXP));
    checkpoint();
    env.finish($sformatf(
               "stray snoop data and SnpResp in %0d rounds: %0d logged the response first, %0d the data",
               Rounds, rsp_logged, dat_logged));
  endtask
endclass

// ----------------------------------------------------------------------------
// Offline cores: common steps
// ----------------------------------------------------------------------------

class mhn_offline_test extends mhn_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Drop every line of the core without an Evict and mark it offline at
  // both slices, with the traffic quiet
  task take_offline(int core);
    line_addr_t held[$];
    env.wait_quiet();
    foreach (env.cores[core].lines[line]) held.push_back(line);
    foreach (held[index]) env.cores[core].silent_drop(held[index]);
    env.cores[core].go_offline();
    env.rule_check.offline[core] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit [31:0] mask;
      bit [11:0] reg_addr;
      reg_addr = (core < 32) ? REG_OFFLINE_LO : REG_OFFLINE_HI;
      read_reg(slice, reg_addr, mask);
      write_reg(slice, reg_addr, mask | 32'(1 << (core % 32)));
      env.model.set_offline(slice, core, 1'b1);
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// A read whose owner is offline
// ----------------------------------------------------------------------------

// The owner holds four lines in UC, drops them without an Evict and is taken
// offline with no purge, so every entry still names it. A ReadShared and a
// ReadUnique of two lines send no snoop, take their data from memory and
// keep the tracker index as DBID. A MakeUnique of the third gets Comp with
// no SnpInvalidate, and a ReadOnce of the fourth reads memory with no
// SnpOnce and leaves the entry as it was.
class test_offline_owner_read extends mhn_offline_test;
  localparam int Owner = 7;
  localparam int SharedReader = 12;
  localparam int UniqueReader = 13;
  localparam int MakeUniqueCore = 14;

  function new(mhn_env env);
    super.new(env);
  endfunction

  function void expect_tracker_dbid(mhn_core_req handle, string what);
    if (handle.dbid < 0 || handle.dbid >= NUM_TRK) begin
      mhn_log::error($sformatf("%s carried DBID %0d, not a tracker index", what, handle.dbid));
    end
  endfunction

  task run();
    line_addr_t  shared_line;
    line_addr_t  unique_line;
    line_addr_t  make_line;
    line_addr_t  once_line;
    mhn_core_req handle;
    mhn_io_req   once;
    int unsigned snoops_before;
    no_backpressure();
    boot();
    shared_line = fresh_line(0);
    unique_line = fresh_line(0);
    make_owned(Owner, shared_line, 1'b0);
    make_owned(Owner, unique_line, 1'b0);
    make_line = fresh_line(0);
    once_line = fresh_line(0);
    make_owned(Owner, make_line, 1'b0);
    make_owned(Owner, once_line, 1'b0);
    take_offline(Owner);
    snoops_before = env.cores[Owner].snoops;

    request(SharedReader, REQ_READ_SHARED, shared_line, handle);
    expect_grant(handle, ST_SC, HOME_NODE_BASE);
    expect_tracker_dbid(handle, "ReadShared");
    expect_state(shared_line, $sformatf("SH2(%0d,%0d)", Owner, SharedReader));

    request(UniqueReader, REQ_READ_UNIQUE, unique_line, handle);
    expect_grant(handle, ST_UC, HOME_NODE_BASE);
    expect_tracker_dbid(handle, "ReadUnique");
    expect_state(unique_line, $sformatf("EX(%0d)", UniqueReader));

    request(MakeUniqueCore, REQ_MAKE_UNIQUE, make_line, handle);
    expect_grant(handle, ST_UC);
    expect_state(make_line, $sformatf("EX(%0d)", MakeUniqueCore));

    io_request(0, REQ_READ_ONCE, once_line, once);
    if (once.err != ERR_OK) mhn_log::error("the ReadOnce of the offline owner's line failed");
    expect_state(once_line, $sformatf("EX(%0d)", Owner));

    if (env.cores[Owner].snoops != snoops_before) begin
      mhn_log::error($sformatf("the offline owner got %0d snoops",
                               env.cores[Owner].snoops - snoops_before));
    end
    checkpoint();
    env.finish("reads of an offline owner's lines served from memory on their trackers");
  endtask
endclass

// ----------------------------------------------------------------------------
// A back-invalidation whose targets are all offline
// ----------------------------------------------------------------------------

// Two cores own every way of one set, or share every line of it with
// +shared, and are taken offline without a purge. With the victim directory
// disabled, a seventeenth miss in the set back-invalidates a way in place
// (CNT_BINV_OTHER). With +victim the victim directory is enabled and filled
// from the set first, so the next miss back-invalidates a victim entry
// (CNT_BINV_OVF). No snoop leaves and memory is not written.
class test_binv_all_offline extends mhn_offline_test;
  localparam int FirstOwner = 7;
  localparam int SecondOwner = 8;
  localparam int Reader = 20;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  lines         [$];
    mhn_core_req handle;
    int          set;
    int unsigned snoops_before;
    int unsigned writes_before [$];
    int unsigned snp_out_before;
    bit [31:0]   overflow_before;
    bit [31:0]   other_before;
    bit [31:0]   overflow_after;
    bit [31:0]   other_after;
    bit          shared;
    bit          victim;
    int          line_count;
    shared = $test$plusargs("shared");
    victim = $test$plusargs("victim");
    no_backpressure();
    boot();
    set_victim_enable(0, victim);
    set        = $urandom_range(NUM_SETS - 1);
    line_count = victim ? NUM_WAYS + NUM_VIC : NUM_WAYS;
    for (int index = 0; index < line_count; index++) begin
      lines.push_back(fresh_line(0, set));
      if (shared) begin
        make_shared(lines[index], '{FirstOwner, SecondOwner});
      end else begin
        make_owned((index % 2 == 0) ? FirstOwner : SecondOwner, lines[index], 1'b0);
      end
    end
    take_offline(FirstOwner);
    take_offline(SecondOwner);
    env.wait_quiet();

    snoops_before  = env.cores[FirstOwner].snoops + env.cores[SecondOwner].snoops;
    snp_out_before = env.snoops_sent[0];
    foreach (lines[way]) writes_before.push_back(env.mems[0].writes_of(lines[way]));
    read_reg(0, REG_CNT_BINV_OVF, overflow_before);
    read_reg(0, REG_CNT_BINV_OTHER, other_before);

    request(Reader, REQ_READ_SHARED, fresh_line(0, set), handle);
    expect_grant(handle, ST_UC, HOME_NODE_BASE);
    env.wait_quiet();

    read_reg(0, REG_CNT_BINV_OVF, overflow_after);
    read_reg(0, REG_CNT_BINV_OTHER, other_after);
    if (other_after - other_before != (victim ? 0 : 1) ||
        overflow_after - overflow_before != (victim ? 1 : 0)) begin
      mhn_log::error($sformatf("CNT_BINV_OTHER rose by %0d and CNT_BINV_OVF by %0d, expected %0d and %0d",
                               other_after - other_before, overflow_after - overflow_before,
                               victim ? 0 : 1, victim ? 1 : 0));
    end
    if (env.snoops_sent[0] != snp_out_before ||
        env.cores[FirstOwner].snoops + env.cores[SecondOwner].snoops != snoops_before) begin
      mhn_log::error($sformatf("%0d snoops left the slice for offline owners",
                               env.snoops_sent[0] - snp_out_before));
    end
    foreach (lines[index]) begin
      if (env.mems[0].writes_of(lines[index]) != writes_before[index]) begin
        mhn_log::error($sformatf("line %0d %s was written to memory", index,
                                 mhn_addr::str(lines[index])));
      end
    end
    checkpoint();
    env.finish($sformatf(
               "back-invalidation of offline %s: CNT_BINV_OTHER %0d, CNT_BINV_OVF %0d, %0d lines lost silently",
               shared ? "sharers" : "owners", other_after, overflow_after,
               env.sb.silent_binv_lines));
  endtask
endclass

// ----------------------------------------------------------------------------
// CleanUnique from a core that dropped its copy
// ----------------------------------------------------------------------------

// The entry lists the core by a pointer, so the slice answers Comp UC without
// data. The requester checker reports the broken rule once, the core keeps
// the line in I, and the next reader gets memory data after a SnpResp I.
class test_cu_after_drop extends mhn_test;
  localparam int Dropper = 21;
  localparam int Sharer = 22;
  localparam int Reader = 23;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req handle;
    int unsigned violations_before;
    no_backpressure();
    boot();
    line = fresh_line(0);
    read_shared(Dropper, line);
    read_shared(Sharer, line);
    expect_state(line, $sformatf("SH2(%0d,%0d)", Dropper, Sharer));
    env.wait_quiet();
    env.cores[Dropper].silent_drop(line);

    violations_before                = env.rule_check.violations;
    env.rule_check.allowed_violations = 1;
    request(Dropper, REQ_CLEAN_UNIQUE, line, handle);
    expect_grant(handle, ST_UC);
    if (handle.got_data) mhn_log::error("the CleanUnique got CompData from a pointer entry");
    if (env.rule_check.violations - violations_before != 1) begin
      mhn_log::error($sformatf("the requester checker reported %0d broken rules, expected 1",
                               env.rule_check.violations - violations_before));
    end
    env.rule_check.allowed_violations = 0;
    if (env.cores[Dropper].state_of(line) != CS_I) begin
      mhn_log::error("the core installed a line with no data");
    end
    expect_state(line, $sformatf("EX(%0d)", Dropper));

    request(Reader, REQ_READ_SHARED, line, handle);
    expect_grant(handle, ST_SC, HOME_NODE_BASE);
    expect_state(line, $sformatf("SH2(%0d,%0d)", Dropper, Reader));
    checkpoint();
    env.finish("CleanUnique after a silent drop: Comp UC, line kept in I, next read from memory");
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_datpath_test_create(string name, mhn_env env);
  test_stream_hold_handover stream_hold_test;
  test_unexp_snoop_together unexp_together_test;
  test_offline_owner_read   offline_owner_test;
  test_binv_all_offline     binv_offline_test;
  test_cu_after_drop        cu_after_drop_test;
  case (name)
    "offline_owner_read": begin
      offline_owner_test = new(env);
      return offline_owner_test;
    end
    "binv_all_offline": begin
      binv_offline_test = new(env);
      return binv_offline_test;
    end
    "cu_after_drop": begin
      cu_after_drop_test = new(env);
      return cu_after_drop_test;
    end
    "unexp_snoop_together": begin
      unexp_together_test = new(env);
      return unexp_together_test;
    end
    "stream_hold_handover": begin
      stream_hold_test = new(env);
      return stream_hold_test;
    end
    default: return null;
  endcase
endfunction
