// ============================================================================
// mhn_tests_traffic.svh  Random traffic, retry and performance tests
// ============================================================================

// ----------------------------------------------------------------------------
// Random mixed traffic on a few sets
// ----------------------------------------------------------------------------

class test_random extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    boot();
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);

    // Two phases, each ending at a quiet point with the directory checks
    for (int phase = 0; phase < 2; phase++) begin
      env.start_random(env.cfg.requests_per_core / 2);
      env.wait_quiet();
      checkpoint();
    end
    env.finish($sformatf(
               "random: %0d cores, %0d lines on %0d sets, max request age %0d",
               env.cfg.cores_active,
               env.pool.size(),
               env.pool_sets.size(),
               env.max_request_age
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Random traffic with heavy backpressure on every channel
// ----------------------------------------------------------------------------

class test_backpressure extends test_random;
  function new(mhn_env env);
    super.new(env);
    env.cfg.input_gap_pct    = 50;
    env.cfg.output_stall_pct = 60;
    env.cfg.axi_stall_pct    = 60;
    env.cfg.mesh_latency_max = 30;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Zero-load ReadShared miss: REQ handshake to ARVALID
// ----------------------------------------------------------------------------

class test_latency extends mhn_test;
  localparam int Limit = 7;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req handle;
    int          worst;
    string       figures;
    no_backpressure();
    env.cfg.mesh_latency_min = 1;
    env.cfg.mesh_latency_max = 1;
    boot();
    worst   = 0;
    figures = "";
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      int latency;
      line = fresh_line(slice);
      env.wait_cycles(20);
      request(5, REQ_READ_SHARED, line, handle);
      latency = int'(env.first_arvalid_cycle[slice]) - int'(env.last_req_cycle[slice]);
      figures = {figures, $sformatf(" slice%0d=%0d", slice, latency)};
      if (latency > worst) worst = latency;
      if (latency < 1 || latency > Limit) begin
        mhn_log::error($sformatf(
                       "slice %0d: ARVALID %0d cycles after the REQ handshake, limit %0d",
                       slice,
                       latency,
                       Limit
                       ));
      end
    end
    checkpoint();
    env.finish($sformatf(
               "zero-load ReadShared miss REQ to ARVALID cycles:%s (limit %0d)", figures, Limit));
  endtask
endclass

// ----------------------------------------------------------------------------
// Every tracker busy: RetryAck, then round-robin CreditGrant
// ----------------------------------------------------------------------------

class test_retry_credit extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    mhn_core_req handles[$];
    boot();

    // Read misses with memory held keep every tracker of slice 0 busy
    env.mems[0].hold_reads = 1'b1;
    for (int round = 0; round < 2; round++) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        handles.push_back(env.cores[core].queue_request(REQ_READ_SHARED, fresh_line(0)));
      end
    end
    env.wait_cycles(1500);
    if (env.retry_acks[0] == 0) mhn_log::error("no RetryAck with every tracker busy");
    env.mems[0].hold_reads = 1'b0;
    foreach (handles[index]) env.wait_done(handles[index], 40000);
    checkpoint();
    if (env.credit_grants[0] != env.retry_acks[0]) begin
      mhn_log::error(
          $sformatf("%0d CreditGrants for %0d RetryAcks", env.credit_grants[0], env.retry_acks[0]));
    end
    env.finish($sformatf(
               "RetryAck %0d, CreditGrant %0d, unfair grants %0d",
               env.retry_acks[0],
               env.credit_grants[0],
               env.model.unfair_grants
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A retried Evict and a ReadShared of the same line from one core
// ----------------------------------------------------------------------------

class test_evict_retry_order extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req evict;
    mhn_core_req again;
    mhn_core_req fillers[$];
    int          sharers[$];
    boot();
    line    = fresh_line(0);
    sharers = '{5, 6};
    make_shared(line, sharers);

    env.mems[0].hold_reads = 1'b1;
    for (int core = 8; core < NUM_CORES; core++) begin
      fillers.push_back(env.cores[core].queue_request(REQ_READ_SHARED, fresh_line(0)));
      fillers.push_back(env.cores[core].queue_request(REQ_READ_SHARED, fresh_line(0)));
    end
    env.wait_cycles(800);
    evict = env.cores[5].queue_request(REQ_EVICT, line);
    again = env.cores[5].queue_request(REQ_READ_SHARED, line);
    env.wait_cycles(800);
    if (!evict.retried) mhn_log::error("the Evict was not retried; trackers were not all busy");
    env.mems[0].hold_reads = 1'b0;
    env.wait_done(evict, 40000);
    env.wait_done(again, 40000);
    foreach (fillers[index]) env.wait_done(fillers[index], 40000);
    if (again.issue_cycle < evict.done_cycle) begin
      mhn_log::error("ReadShared was sent before the Evict completed");
    end
    checkpoint();
    env.finish($sformatf(
               "Evict retries %0d, ReadShared retries %0d, resends checked %0d",
               evict.retries,
               again.retries,
               env.rule_check.resends_checked
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// R1: forwarded read whose dirty data to home is late
// ----------------------------------------------------------------------------

class test_r1_late_fwd_data extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req first;
    mhn_core_req second;
    mhn_core_req third;
    int unsigned snoops_before;
    boot();
    line = fresh_line(0);
    make_owned(9, line, 1'b1);

    // Only the SnpRespDataFwded to home is delayed. The next reads are sent
    // once the forwarding snoop has reached 9, so they are ordered after it.
    env.xbar.add_rule(1'b1, 9, HOME_NODE_BASE, int'(DAT_SNP_RESP_DATA_FWDED), 400, 2);
    snoops_before = env.cores[9].snoops;
    first = env.cores[17].queue_request(REQ_READ_SHARED, line);
    while (env.cores[9].snoops == snoops_before) env.wait_cycles(1);
    second = env.cores[3].queue_request(REQ_READ_UNIQUE, line);
    third  = env.cores[4].queue_request(REQ_READ_SHARED, line);
    env.wait_done(first);
    env.wait_done(second, 4000);
    env.wait_done(third, 4000);
    if (second.done_cycle < first.done_cycle + 300) begin
      mhn_log::error($sformatf(
                     "ReadUnique done %0d cycles after the forwarded read",
                     second.done_cycle - first.done_cycle
                     ));
    end
    checkpoint();
    env.finish($sformatf(
               "late SnpRespDataFwded: next reads done at +%0d and +%0d cycles",
               second.done_cycle - first.done_cycle,
               third.done_cycle - first.done_cycle
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// R8: ReadUnique on a full COARSE entry while other reads flow
// ----------------------------------------------------------------------------

class test_r8_coarse_ru extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t  line;
    mhn_core_req unique_read;
    mhn_core_req others      [$];
    int          sharers     [$];
    int unsigned done_during;
    int unsigned worst;
    env.cfg.mem_latency_min = 2;
    env.cfg.mem_latency_max = 4;
    boot();
    line = fresh_line(0);
    for (int group = 0; group < 16; group++) sharers.push_back(group * 4);
    make_shared(line, sharers);
    expect_state(line, "COARSE(ffff)");

    unique_read = env.cores[1].queue_request(REQ_READ_UNIQUE, line);
    for (int core = 2; core < NUM_CORES; core += 4) begin
      others.push_back(env.cores[core].queue_request(REQ_READ_SHARED, fresh_line(0)));
      others.push_back(env.cores[core+1].queue_request(REQ_READ_SHARED, fresh_line(0)));
    end
    env.wait_done(unique_read, 10000);
    done_during = 0;
    worst       = 0;
    foreach (others[index]) begin
      env.wait_done(others[index], 10000);
      if (others[index].done_cycle < unique_read.done_cycle) done_during++;
      if (others[index].done_cycle - others[index].issue_cycle > worst) begin
        worst = others[index].done_cycle - others[index].issue_cycle;
      end
    end
    if (done_during == 0) mhn_log::error("no other read completed during the COARSE ReadUnique");
    expect_state(line, "EX(1)");
    checkpoint();
    env.finish($sformatf(
               "COARSE ReadUnique %0d cycles, %0d of %0d other reads done meanwhile, worst %0d",
               unique_read.done_cycle - unique_read.issue_cycle,
               done_during,
               others.size(),
               worst
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Accepted requests per cycle under the throughput conditions
// ----------------------------------------------------------------------------

class test_throughput extends mhn_test;
  localparam int Warmup = 2000;
  localparam int Window = 20000;
  localparam int MeshLatency = 4;
  localparam real Target = 0.45;

  function new(mhn_env env);
    super.new(env);
    no_backpressure();
    env.cfg.mesh_latency_min  = MeshLatency;
    env.cfg.mesh_latency_max  = MeshLatency;
    env.cfg.mem_latency_min   = 80;
    env.cfg.mem_latency_max   = 80;
    env.cfg.bresp_latency_min = 80;
    env.cfg.bresp_latency_max = 80;
    env.cfg.max_outstanding   = 8;
    env.cfg.cache_lines       = 64;
    env.cfg.wb_pct            = 20;
    env.cfg.open_loop         = 1'b1;
    env.cfg.silent_drop_pct   = 0;
    env.cfg.check_directory   = 1'b0;
    // Each core sends one request every 69 cycles from a random phase, which
    // offers 0.464 requests per cycle to each slice
    env.cfg.issue_period      = 69;
    void'($value$plusargs("period=%d", env.cfg.issue_period));
  endfunction

  task run();
    int unsigned        accepted_start[TB_SLICES];
    int unsigned        retries_start [TB_SLICES];
    int unsigned        errors_start;
    bit          [31:0] high_water    [TB_SLICES];
    real                rate          [TB_SLICES];
    int unsigned        retries;
    int unsigned        writebacks;
    int unsigned        total;
    string              figures;
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) write_reg(slice, REG_TRK_HWM, 0);
    env.start_random(1 << 30);
    env.wait_cycles(Warmup);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      accepted_start[slice] = env.req_accepted[slice];
      retries_start[slice]  = env.retry_acks[slice];
    end
    env.wait_cycles(Window);
    figures = "";
    retries = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      int unsigned accepted;
      accepted = (env.req_accepted[slice] - accepted_start[slice]) -
          (env.retry_acks[slice] - retries_start[slice]);
      rate[slice] = real'(accepted) / real'(Window);
      retries += env.retry_acks[slice];
    end
    foreach (env.cores[core]) env.cores[core].requests_left = 0;
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) read_reg(slice, REG_TRK_HWM, high_water[slice]);
    writebacks = 0;
    total      = 0;
    foreach (env.cores[core]) begin
      total += env.cores[core].issued;
      if (env.cores[core].op_count.exists(REQ_WRITE_BACK_FULL)) begin
        writebacks += env.cores[core].op_count[REQ_WRITE_BACK_FULL];
      end
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      figures = {
        figures,
        $sformatf(" slice%0d %0.3f/cycle TRK_HWM %0d;", slice, rate[slice], high_water[slice][6:0])
      };
      if (rate[slice] < Target) begin
        mhn_log::error(
            $sformatf(
            "slice %0d accepted %0.3f requests per cycle, target %0.2f", slice, rate[slice], Target
            ));
      end
    end
    if (retries != 0) mhn_log::error($sformatf("%0d RetryAcks in the throughput run", retries));
    begin
      req_op_e measured[3];
      measured = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_WRITE_BACK_FULL};
      foreach (measured[index]) begin
        longint unsigned sum;
        int unsigned     count;
        sum   = 0;
        count = 0;
        foreach (env.cores[core]) begin
          if (env.cores[core].latency_count.exists(measured[index])) begin
            sum += env.cores[core].latency_sum[measured[index]];
            count += env.cores[core].latency_count[measured[index]];
          end
        end
        mhn_log::info($sformatf(
                      "mean %s time at the requester %0d cycles over %0d",
                      measured[index].name(),
                      count == 0 ? 0 : sum / count,
                      count
                      ));
      end
    end
    checkpoint();
    env.finish($sformatf(
               "throughput:%s offered %0.3f, RetryAck %0d, WriteBackFull %0d%%, mesh latency %0d, %0d outstanding per core",
               figures,
               env.cfg.issue_period > 0 ? real'(NUM_CORES) / real'(env.cfg.issue_period * TB_SLICES) :
                   real'(NUM_CORES * env.cfg.issue_per_10k) / real'(10000 * TB_SLICES),
               retries,
               total == 0 ? 0 : writebacks * 100 / total,
               MeshLatency,
               env.cfg.max_outstanding
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Throughput with random arrivals at the same offered rate
// ----------------------------------------------------------------------------

class test_throughput_poisson extends test_throughput;
  function new(mhn_env env);
    super.new(env);
    // Each core sends with probability issue_per_10k / 10000 in every cycle
    env.cfg.issue_period = 0;
  endfunction
endclass
