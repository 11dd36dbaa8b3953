// ============================================================================
// tb_mhn_snp.sv : Unit test of the snoop engine
// ============================================================================

module tb_mhn_snp;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam slice_idx_t SliceIndex = 5'd7;
  localparam node_id_t NodeId = 7'd103;
  localparam int WatchdogLimit = 2000;
  localparam int DoneLatency = 12;
  localparam int RandomJobs = 1500;
  localparam int SlotBase = 1 << (AGENT_W - 1);

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          trk_snp_job_valid;
  trk_snp_job_t                  trk_snp_job;
  logic                          snp_trk_job_ready;
  logic          [  SNP_JOB_W:0] snp_trk_free_jobs;
  logic                          snp_out_valid;
  logic                          snp_out_ready;
  snp_flit_t                     snp_out_flit;
  logic                          rsp_in_valid;
  rsp_flit_t                     rsp_in_flit;
  logic                          dat_trk_evt_valid;
  dat_trk_evt_t                  dat_trk_evt;
  logic                          snp_trk_done_valid;
  snp_trk_done_t                 snp_trk_done;
  logic          [NUM_CORES-1:0] csr_offline_mask;
  node_id_t                      dat_snp_evt_src_id;
  logic                          snp_trk_evt_valid;
  logic                          snp_csr_unexp_valid;
  unexp_log_t                    snp_csr_unexp;
  logic                          snp_csr_unexp_data_valid;
  unexp_log_t                    snp_csr_unexp_data;

  mhn_snp u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_idx         (SliceIndex),
      .strap_node_id           (NodeId),
      .trk_snp_job_valid       (trk_snp_job_valid),
      .trk_snp_job             (trk_snp_job),
      .snp_trk_job_ready       (snp_trk_job_ready),
      .snp_trk_free_jobs       (snp_trk_free_jobs),
      .snp_out_valid           (snp_out_valid),
      .snp_out_ready           (snp_out_ready),
      .snp_out_flit            (snp_out_flit),
      .rsp_in_valid            (rsp_in_valid),
      .rsp_in_flit             (rsp_in_flit),
      .dat_trk_evt_valid       (dat_trk_evt_valid),
      .dat_trk_evt             (dat_trk_evt),
      .dat_snp_evt_src_id      (dat_snp_evt_src_id),
      .snp_trk_evt_valid       (snp_trk_evt_valid),
      .snp_trk_done_valid      (snp_trk_done_valid),
      .snp_trk_done            (snp_trk_done),
      .csr_offline_mask        (csr_offline_mask),
      .snp_csr_unexp_valid     (snp_csr_unexp_valid),
      .snp_csr_unexp           (snp_csr_unexp),
      .snp_csr_unexp_data_valid(snp_csr_unexp_data_valid),
      .snp_csr_unexp_data      (snp_csr_unexp_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    trk_snp_job_t         job;
    logic [NUM_CORES-1:0] target;
    int                   to_send;
    int                   sent;
    int                   answered;
    bit                   any_fwded;
    bit                   any_data;
    bit                   any_dirty;
    cstate_e              owner_final;
    int                   complete_cycle;
    int                   accept_cycle;
    int                   first_snoop;
  } job_model_t;

  typedef struct {
    int           due;
    bit           is_dat;
    rsp_flit_t    rsp;
    dat_trk_evt_t evt;
  } response_t;

  job_model_t                  jobs                [int];
  response_t                   responses           [$];
  trk_snp_job_t                job_queue           [$];
  int                          first_delay         [int];
  int                          error_count;
  int                          cycle;
  int                          idle_cycles;
  int                          occupied;
  int                          ready_percent;
  int                          respond_delay;
  int                          snoops_seen;
  int                          dones_seen;
  int                          unexpected_sent;
  int                          unexpected_seen;
  int                          unexpected_together;
  bit                          unexpected_rsp_now;
  bit                          unexpected_dat_now;
  int                          answer_dat_percent;
  logic         [NUM_BINV-1:0] binv_txn_seen;
  logic                        inject_rsp_valid;
  rsp_flit_t                   inject_rsp;
  logic                        inject_dat_valid;
  dat_trk_evt_t                inject_dat;

  // Line address rebuilt with the slice index, from the architecture's fold
  function automatic logic [41:0] line_address(line_t line);
    logic [47:0] addr;
    logic [ 4:0] fold;
    addr = {line, 11'd0};
    fold = SliceIndex;
    for (int low = 11; low < 48; low += 5) fold ^= 5'(addr >> low);
    addr[10:6] = fold;
    return addr[47:6];
  endfunction

  // Agent numbering of the testbench: trackers from 0, slots from SlotBase
  function automatic int slot_agent(int slot);
    return SlotBase + slot;
  endfunction

  function automatic int agent_txn(int agent);
    if (agent >= SlotBase) return 64 + agent - SlotBase;
    return agent;
  endfunction

  // -1 for a TxnID that names no agent
  function automatic int txn_agent(int txn);
    if (txn < NUM_TRK) return txn;
    if (txn >= 64 && txn < 64 + NUM_BINV) return SlotBase + txn - 64;
    return -1;
  endfunction

  function automatic int random_agent();
    if ($urandom_range(99) < 15) return slot_agent($urandom_range(NUM_BINV - 1));
    return $urandom_range(NUM_TRK - 1);
  endfunction

  function automatic int pointer(trk_snp_job_t job, int slot);
    return job.prior.sharers[slot*6+:6];
  endfunction

  // Cores a job must snoop
  function automatic logic [NUM_CORES-1:0] expected_targets(trk_snp_job_t job,
                                                            logic [NUM_CORES-1:0] offline);
    logic [NUM_CORES-1:0] target;
    int pointers;
    target   = '0;
    pointers = 0;
    case (job.prior.fmt)
      FMT_EX, FMT_SH1: pointers = 1;
      FMT_SH2:         pointers = 2;
      FMT_SH3:         pointers = 3;
      default:         pointers = 0;
    endcase
    if (job.snp_tgt == TGT_NONE) return target;
    if (job.snp_tgt == TGT_OWNER) begin
      if (pointers > 0) target[pointer(job, 0)] = 1'b1;
    end else if (job.prior.fmt == FMT_COARSE) begin
      for (int core = 0; core < NUM_CORES; core++) target[core] = job.prior.sharers[core/4];
    end else begin
      for (int slot = 0; slot < pointers; slot++) target[pointer(job, slot)] = 1'b1;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      if (offline[core]) target[core] = 1'b0;
      if (job.snp_tgt == TGT_ALL_BUT_R && job.req_id == core) target[core] = 1'b0;
    end
    return target;
  endfunction

  function automatic trk_snp_job_t make_job(int agent, fmt_e fmt, snp_tgt_e tgt, snp_op_e op,
                                            int req, int ptr0, int ptr1, int ptr2,
                                            logic [15:0] groups);
    trk_snp_job_t job;
    job           = '0;
    job.agent     = agent_t'(agent);
    job.snp_op    = op;
    job.snp_tgt   = tgt;
    job.prior.fmt = fmt;
    job.req_id    = node_id_t'(req);
    job.req_txn   = txn_id_t'($urandom);
    job.line      = line_t'({$urandom, $urandom});
    case (fmt)
      FMT_EX, FMT_SH1: job.prior.sharers = sharers_t'(ptr0);
      FMT_SH2:         job.prior.sharers = sharers_t'({6'(ptr1), 6'(ptr0)});
      FMT_SH3:         job.prior.sharers = {6'(ptr2), 6'(ptr1), 6'(ptr0)};
      FMT_COARSE:      job.prior.sharers = sharers_t'(groups);
      default:         job.prior.sharers = '0;
    endcase
    return job;
  endfunction

  function automatic trk_snp_job_t random_job(int agent);
    int       pick;
    int       cores[3];
    fmt_e     fmt;
    snp_tgt_e tgt;
    snp_op_e  op;
    int       req;
    for (int index = 0; index < 3; index++) begin
      do
      cores[index] = $urandom_range(63);
      while ((index > 0 && cores[index] == cores[0]) || (index > 1 && cores[index] == cores[1]));
    end
    pick = $urandom_range(99);
    if (pick < 30) fmt = FMT_EX;
    else if (pick < 45) fmt = FMT_SH1;
    else if (pick < 58) fmt = FMT_SH2;
    else if (pick < 70) fmt = FMT_SH3;
    else if (pick < 95) fmt = FMT_COARSE;
    else fmt = FMT_INV;
    if (fmt == FMT_EX && $urandom_range(1)) begin
      tgt = TGT_OWNER;
      op  = snp_op_e'($urandom_range(1, 5));
      if (op == SNP_INVALIDATE) op = SNP_SHARED_FWD;
    end else begin
      tgt = $urandom_range(1) ? TGT_ALL : TGT_ALL_BUT_R;
      op  = $urandom_range(3) == 0 ? SNP_UNIQUE : SNP_INVALIDATE;
    end
    // The requester is often one of the sharers
    pick = $urandom_range(99);
    if (pick < 40) req = cores[$urandom_range(2)];
    else if (pick < 55) req = $urandom_range(64, 71);
    else req = $urandom_range(63);
    return make_job(
        agent,
        fmt,
        tgt,
        op,
        req,
        cores[0],
        cores[1],
        cores[2],
        16'($urandom) & (($urandom_range(
            3) == 0) ? 16'hFFFF : 16'h0F0F)
    );
  endfunction

  function automatic bit agent_in_use(int agent);
    if (jobs.exists(agent)) return 1'b1;
    foreach (job_queue[index]) if (job_queue[index].agent == agent) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(negedge clk) begin
    response_t due_rsp   [$];
    response_t due_dat   [$];
    bit        rsp_taken;
    bit        dat_taken;

    if (!trk_snp_job_valid || snp_trk_job_ready) begin
      if (job_queue.size() != 0 && $urandom_range(99) < 70) begin
        trk_snp_job_valid <= 1'b1;
        trk_snp_job       <= job_queue[0];
      end else begin
        trk_snp_job_valid <= 1'b0;
        trk_snp_job       <= trk_snp_job_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end
    snp_out_ready <= ($urandom_range(99) < ready_percent);

    // At most one RSP flit and one data event a cycle, the oldest due first
    rsp_taken = 1'b0;
    dat_taken = 1'b0;
    rsp_in_valid       <= 1'b0;
    rsp_in_flit        <= rsp_flit_t'({$urandom, $urandom});
    dat_trk_evt_valid  <= 1'b0;
    dat_trk_evt        <= dat_trk_evt_t'($urandom);
    dat_snp_evt_src_id <= node_id_t'($urandom);
    for (int index = 0; index < responses.size(); index++) begin
      if (responses[index].due > cycle) continue;
      if (!responses[index].is_dat && !rsp_taken) begin
        rsp_in_valid <= 1'b1;
        rsp_in_flit  <= responses[index].rsp;
        rsp_taken = 1'b1;
        responses.delete(index);
        index--;
      end else if (responses[index].is_dat && !dat_taken) begin
        dat_trk_evt_valid <= 1'b1;
        dat_trk_evt       <= responses[index].evt;
        dat_taken = 1'b1;
        responses.delete(index);
        index--;
      end
    end
    if (inject_rsp_valid && !rsp_taken) begin
      rsp_in_valid <= 1'b1;
      rsp_in_flit  <= inject_rsp;
      inject_rsp_valid = 1'b0;
    end
    if (inject_dat_valid && !dat_taken) begin
      dat_trk_evt_valid <= 1'b1;
      dat_trk_evt       <= inject_dat;
      inject_dat_valid = 1'b0;
    end
  end

  // A core's answer to a snoop
  task automatic schedule_answer(snp_flit_t flit);
    response_t answer;
    bit        forward;
    forward       = flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};
    answer.due    = cycle + 1 + $urandom_range(respond_delay);
    answer.is_dat = ($urandom_range(99) < answer_dat_percent);
    answer.rsp    = '0;
    answer.evt    = '0;
    if (answer.is_dat) begin
      answer.evt.agent      = agent_t'(txn_agent(flit.txn_id));
      answer.evt.kind       = DEV_SNOOP_DATA;
      answer.evt.resp       = cstate_e'($urandom_range(4));
      answer.evt.pass_dirty = $urandom_range(1);
      answer.evt.fwded      = forward && $urandom_range(1);
      answer.evt.err        = resp_err_e'($urandom_range(3));
    end else begin
      answer.rsp.tgt_id     = NodeId;
      answer.rsp.src_id     = flit.tgt_id;
      answer.rsp.txn_id     = flit.txn_id;
      answer.rsp.opcode     = (forward && $urandom_range(1)) ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
      answer.rsp.resp       = cstate_e'($urandom_range(4));
      answer.rsp.pass_dirty = $urandom_range(1);
    end
    responses.push_back(answer);
  endtask

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      if (snp_trk_job_ready !== 1'b0 || snp_out_valid !== 1'b0 || snp_trk_done_valid !== 1'b0) begin
        $error("ready or valid high in reset");
        error_count++;
      end
    end else begin
      cycle++;
      idle_cycles++;

      // Completion
      if (snp_trk_done_valid) begin
        int agent;
        idle_cycles = 0;
        dones_seen++;
        occupied--;
        agent = snp_trk_done.agent;
        if (!jobs.exists(agent)) begin
          $error("done for agent %0d, which has no job", agent);
          error_count++;
        end else if (jobs[agent].sent != jobs[agent].to_send ||
                     jobs[agent].answered != jobs[agent].to_send) begin
          $error("done for agent %0d with %0d of %0d snoops sent and %0d answered", agent,
                 jobs[agent].sent, jobs[agent].to_send, jobs[agent].answered);
          error_count++;
          jobs.delete(agent);
        end else begin
          if (snp_trk_done.any_fwded !== jobs[agent].any_fwded ||
              snp_trk_done.any_data !== jobs[agent].any_data ||
              snp_trk_done.any_dirty !== jobs[agent].any_dirty ||
              snp_trk_done.owner_final !== jobs[agent].owner_final) begin
            $error("agent %0d merge %p, expected fwded %b data %b dirty %b owner %s", agent,
                   snp_trk_done, jobs[agent].any_fwded, jobs[agent].any_data,
                   jobs[agent].any_dirty, jobs[agent].owner_final.name());
            error_count++;
          end
          jobs.delete(agent);
        end
      end

      // Free slots
      if (snp_trk_free_jobs !== (SNP_JOB_W + 1)'(NUM_SNP_JOBS - occupied) && cycle > 1) begin
        $error("free jobs %0d, expected %0d", snp_trk_free_jobs, NUM_SNP_JOBS - occupied);
        error_count++;
      end

      // Job handshake
      if (trk_snp_job_valid && snp_trk_job_ready) begin
        job_model_t model;
        idle_cycles          = 0;
        model.job            = trk_snp_job;
        model.target         = expected_targets(trk_snp_job, csr_offline_mask);
        model.to_send        = $countones(model.target);
        model.sent           = 0;
        model.answered       = 0;
        model.any_fwded      = 1'b0;
        model.any_data       = 1'b0;
        model.any_dirty      = 1'b0;
        model.owner_final    = ST_I;
        model.complete_cycle = (model.to_send == 0) ? cycle : -1;
        model.accept_cycle   = cycle;
        model.first_snoop    = -1;
        if (jobs.exists(int'(trk_snp_job.agent))) begin
          $error("agent %0d sent a second job", trk_snp_job.agent);
          error_count++;
        end
        jobs[int'(trk_snp_job.agent)] = model;
        void'(job_queue.pop_front());
        occupied++;
      end

      // SNP out
      if (snp_out_valid && snp_out_ready) begin
        int agent;
        int core;
        idle_cycles = 0;
        snoops_seen++;
        agent = txn_agent(snp_out_flit.txn_id);
        core  = snp_out_flit.tgt_id;
        if (snp_out_flit.txn_id >= 64 && snp_out_flit.txn_id < 64 + NUM_BINV) begin
          binv_txn_seen[snp_out_flit.txn_id-64] = 1'b1;
        end
        if (!jobs.exists(agent) || core >= NUM_CORES) begin
          $error("snoop to %0d for agent %0d, which has no job", core, agent);
          error_count++;
        end else if (!jobs[agent].target[core]) begin
          $error("snoop to core %0d for agent %0d is not expected", core, agent);
          error_count++;
        end else begin
          trk_snp_job_t job;
          job = jobs[agent].job;
          jobs[agent].target[core] = 1'b0;
          jobs[agent].sent++;
          if (jobs[agent].first_snoop < 0) begin
            jobs[agent].first_snoop = cycle;
            first_delay[agent] = cycle - jobs[agent].accept_cycle;
          end
          if (snp_out_flit.src_id !== NodeId || snp_out_flit.opcode !== job.snp_op ||
              snp_out_flit.addr !== line_address(
                  job.line
              ) || ((job.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) &&
                    (snp_out_flit.fwd_nid !== job.req_id ||
                     snp_out_flit.fwd_txn_id !== job.req_txn))) begin
            $error("snoop fields %p for agent %0d", snp_out_flit, agent);
            error_count++;
          end
          if (csr_offline_mask[core]) begin
            $error("snoop to offline core %0d", core);
            error_count++;
          end
          schedule_answer(snp_out_flit);
        end
      end

      // Responses delivered this cycle
      unexpected_rsp_now = 1'b0;
      unexpected_dat_now = 1'b0;
      if (rsp_in_valid && rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
        int agent;
        agent = txn_agent(rsp_in_flit.txn_id);
        if (jobs.exists(agent) && jobs[agent].answered < jobs[agent].sent) begin
          jobs[agent].answered++;
          if (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED) jobs[agent].any_fwded = 1'b1;
          if (jobs[agent].job.snp_tgt == TGT_OWNER) jobs[agent].owner_final = rsp_in_flit.resp;
        end else begin
          unexpected_rsp_now = 1'b1;
        end
      end
      if (dat_trk_evt_valid && dat_trk_evt.kind == DEV_SNOOP_DATA) begin
        int agent;
        agent = dat_trk_evt.agent;
        if (jobs.exists(agent) && jobs[agent].answered < jobs[agent].sent) begin
          jobs[agent].answered++;
          jobs[agent].any_data = 1'b1;
          if (dat_trk_evt.fwded) jobs[agent].any_fwded = 1'b1;
          if (dat_trk_evt.pass_dirty) jobs[agent].any_dirty = 1'b1;
          if (jobs[agent].job.snp_tgt == TGT_OWNER) jobs[agent].owner_final = dat_trk_evt.resp;
        end else begin
          unexpected_dat_now = 1'b1;
        end
      end

      // Unexpected responses and data are each reported in their cycle
      if (snp_csr_unexp_valid !== unexpected_rsp_now) begin
        $error("unexpected RSP report %b, expected %b", snp_csr_unexp_valid, unexpected_rsp_now);
        error_count++;
      end else if (unexpected_rsp_now) begin
        unexpected_seen++;
        if (snp_csr_unexp.is_dat !== 1'b0 || snp_csr_unexp.src_id !== rsp_in_flit.src_id ||
            snp_csr_unexp.txn_id !== rsp_in_flit.txn_id ||
            snp_csr_unexp.opcode !== rsp_in_flit.opcode) begin
          $error("unexpected RSP report %p", snp_csr_unexp);
          error_count++;
        end
      end
      if (snp_trk_evt_valid !== (dat_trk_evt_valid && !unexpected_dat_now)) begin
        $error("event to the trackers %b with unexpected data %b", snp_trk_evt_valid,
               unexpected_dat_now);
        error_count++;
      end
      if (snp_csr_unexp_data_valid !== unexpected_dat_now) begin
        $error("unexpected DAT report %b, expected %b", snp_csr_unexp_data_valid,
               unexpected_dat_now);
        error_count++;
      end else if (unexpected_dat_now) begin
        unexpected_seen++;
        if (unexpected_rsp_now) unexpected_together++;
        if (snp_csr_unexp_data.is_dat !== 1'b1 ||
            snp_csr_unexp_data.src_id !== dat_snp_evt_src_id ||
            snp_csr_unexp_data.txn_id !== txn_id_t'(agent_txn(
                dat_trk_evt.agent
            ))) begin
          $error("unexpected DAT report %p", snp_csr_unexp_data);
          error_count++;
        end
      end

      // Every finished job completes within a bound
      foreach (jobs[agent]) begin
        if (jobs[agent].complete_cycle < 0 && jobs[agent].sent == jobs[agent].to_send &&
            jobs[agent].answered == jobs[agent].to_send) begin
          jobs[agent].complete_cycle = cycle;
        end
        if (jobs[agent].complete_cycle >= 0 && cycle - jobs[agent].complete_cycle > DoneLatency) begin
          $error("agent %0d finished at cycle %0d and is not done", agent,
                 jobs[agent].complete_cycle);
          error_count++;
          jobs[agent].complete_cycle = cycle;
        end
      end

      if (jobs.size() == 0 && job_queue.size() == 0) idle_cycles = 0;
      if (idle_cycles > WatchdogLimit) begin
        $fatal(1, "no progress for %0d cycles with %0d jobs", idle_cycles, jobs.size());
      end
    end
  end

  // ==========================================================================
  // Helpers for the sequences
  // ==========================================================================

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (jobs.size() != 0 || job_queue.size() != 0 || responses.size() != 0 ||
           inject_rsp_valid || inject_dat_valid) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "jobs did not drain (%0d left)", jobs.size());
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic add_job(trk_snp_job_t job);
    job_queue.push_back(job);
  endtask

  // Injections are set just after a rising edge, so the driver picks them up
  // at the next falling edge with no race
  task automatic inject_unexpected_rsp(int txn, rsp_op_e op);
    do @(posedge clk); while (inject_rsp_valid);
    #1;
    inject_rsp        = '0;
    inject_rsp.src_id = node_id_t'($urandom_range(63));
    inject_rsp.txn_id = txn_id_t'(txn);
    inject_rsp.opcode = op;
    inject_rsp_valid  = 1'b1;
    unexpected_sent++;
  endtask

  task automatic inject_unexpected_dat(int agent);
    do @(posedge clk); while (inject_dat_valid);
    #1;
    inject_dat       = '0;
    inject_dat.agent = agent_t'(agent);
    inject_dat.kind  = DEV_SNOOP_DATA;
    inject_dat.fwded = $urandom_range(1);
    inject_dat_valid = 1'b1;
    unexpected_sent++;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    trk_snp_job_valid = 1'b0;
    inject_rsp_valid = 1'b0;
    inject_dat_valid = 1'b0;
    rst_n = 1'b1;
    jobs.delete();
    job_queue.delete();
    responses.delete();
    occupied = 0;
    cycle    = 0;
  endtask

  // ==========================================================================
  // Directed sequences
  // ==========================================================================

  task automatic run_formats();
    // Owner snoops, with forwarding fields
    add_job(make_job(1, FMT_EX, TGT_OWNER, SNP_SHARED_FWD, 17, 9, 0, 0, 0));
    add_job(make_job(2, FMT_EX, TGT_OWNER, SNP_UNIQUE_FWD, 70, 33, 0, 0, 0));
    add_job(make_job(3, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 63, 0, 0, 0));
    add_job(make_job(4, FMT_EX, TGT_ALL, SNP_UNIQUE, 65, 0, 0, 0, 0));
    // Pointer sharers, with and without the requester
    add_job(make_job(5, FMT_SH1, TGT_ALL_BUT_R, SNP_INVALIDATE, 12, 12, 0, 0, 0));
    add_job(make_job(6, FMT_SH2, TGT_ALL_BUT_R, SNP_INVALIDATE, 3, 3, 9, 0, 0));
    add_job(make_job(7, FMT_SH3, TGT_ALL_BUT_R, SNP_INVALIDATE, 40, 5, 40, 61, 0));
    add_job(make_job(8, FMT_SH3, TGT_ALL, SNP_INVALIDATE, 40, 5, 40, 61, 0));
    wait_idle();
    // Coarse: the requester is skipped only for all-but-requester
    add_job(make_job(9, FMT_COARSE, TGT_ALL_BUT_R, SNP_INVALIDATE, 21, 0, 0, 0, 16'h8421));
    add_job(make_job(10, FMT_COARSE, TGT_ALL, SNP_UNIQUE, 21, 0, 0, 0, 16'h0060));
    add_job(make_job(11, FMT_COARSE, TGT_ALL_BUT_R, SNP_INVALIDATE, 68, 0, 0, 0, 16'hFFFF));
    // No target at all: invalid prior, an empty coarse vector, a lone requester
    add_job(make_job(12, FMT_INV, TGT_ALL, SNP_INVALIDATE, 68, 0, 0, 0, 0));
    add_job(make_job(13, FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 68, 0, 0, 0, 16'h0000));
    add_job(make_job(14, FMT_SH1, TGT_ALL_BUT_R, SNP_INVALIDATE, 30, 30, 0, 0, 0));
    wait_idle();
  endtask

  task automatic run_offline();
    @(negedge clk);
    csr_offline_mask = '0;
    csr_offline_mask[9] = 1'b1;
    csr_offline_mask[40] = 1'b1;
    csr_offline_mask[23:20] = 4'hF;
    csr_offline_mask[44] = 1'b1;
    csr_offline_mask[46:45] = 2'b11;
    // Owner offline: done at once with owner_final I
    add_job(make_job(20, FMT_EX, TGT_OWNER, SNP_UNIQUE_FWD, 17, 9, 0, 0, 0));
    add_job(make_job(21, FMT_SH3, TGT_ALL, SNP_INVALIDATE, 1, 5, 40, 9, 0));
    // Group 5 fully offline, group 11 left with only the requester
    add_job(make_job(22, FMT_COARSE, TGT_ALL_BUT_R, SNP_INVALIDATE, 47, 0, 0, 0, 16'h0820));
    add_job(make_job(23, FMT_COARSE, TGT_ALL, SNP_UNIQUE, 47, 0, 0, 0, 16'h0821));
    wait_idle();
    @(negedge clk);
    csr_offline_mask = '0;
  endtask

  task automatic run_round_robin();
    int long_trk;
    int fwd_trk;
    long_trk = 30;
    fwd_trk = 31;
    ready_percent = 100;
    respond_delay = 3;
    first_delay.delete();
    add_job(make_job(long_trk, FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 2, 0, 0, 0, 16'hFFFF));
    add_job(make_job(fwd_trk, FMT_EX, TGT_OWNER, SNP_SHARED_FWD, 2, 50, 0, 0, 0));
    repeat (20) @(posedge clk);
    if (!first_delay.exists(fwd_trk) || first_delay[fwd_trk] > 3 || !jobs.exists(long_trk)) begin
      $error("forwarding snoop held up behind a coarse fan-out");
      error_count++;
    end
    wait_idle();
  endtask

  task automatic run_unexpected();
    // Trackers with no job, a CompAck and other data events are not snoop responses
    inject_unexpected_rsp(50, RSP_SNP_RESP);
    inject_unexpected_dat(51);
    inject_unexpected_rsp(52, RSP_SNP_RESP_FWDED);
    do @(posedge clk); while (inject_rsp_valid);
    #1;
    inject_rsp        = '0;
    inject_rsp.txn_id = 8'd53;
    inject_rsp.opcode = RSP_COMP_ACK;
    inject_rsp_valid  = 1'b1;
    do @(posedge clk); while (inject_dat_valid);
    #1;
    inject_dat       = '0;
    inject_dat.agent = agent_t'(54);
    inject_dat.kind  = DEV_WRITE_DATA;
    inject_dat_valid = 1'b1;
    // Slot TxnIDs with no job, and TxnIDs that name no agent
    inject_unexpected_rsp(64 + 3, RSP_SNP_RESP);
    inject_unexpected_dat(slot_agent(NUM_BINV - 1));
    inject_unexpected_rsp(64 + NUM_BINV, RSP_SNP_RESP);
    inject_unexpected_rsp(NUM_TRK, RSP_SNP_RESP_FWDED);
    inject_unexpected_rsp(255, RSP_SNP_RESP);
    wait_idle();
    if (unexpected_seen != unexpected_sent) begin
      $error("%0d unexpected responses reported of %0d", unexpected_seen, unexpected_sent);
      error_count++;
    end
  endtask

  // Every slot beside the tracker of the same low index, so that TxnIDs
  // 64 to 71 and 0 to 7 are outstanding together
  task automatic run_binv();
    int guard;
    binv_txn_seen = '0;
    respond_delay = 12;
    answer_dat_percent = 50;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot % 2 == 0) begin
        add_job(make_job(slot_agent(slot), FMT_EX, TGT_OWNER, SNP_UNIQUE, 0, 8 * slot, 0, 0, 0));
      end else begin
        add_job(make_job(
                slot_agent(slot), FMT_SH3, TGT_ALL, SNP_INVALIDATE, 0, slot, slot + 20, slot + 40, 0
                ));
      end
      add_job(make_job(slot, FMT_SH2, TGT_ALL, SNP_INVALIDATE, 1, 8 * slot + 1, 8 * slot + 2, 0, 0
              ));
    end
    // A slot holds one job at a time, so its coarse job waits for the first to finish
    guard = 0;
    while (agent_in_use(
        slot_agent(3)
    )) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "slot 3 job never finished");
    end
    add_job(make_job(slot_agent(3), FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 0, 0, 0, 0, 16'h1111));
    wait_idle();
    if (binv_txn_seen != '1) begin
      $error("slot TxnIDs seen on SNP out: %b", binv_txn_seen);
      error_count++;
    end
  endtask

  // Responses to other slots while one slot waits for its owner
  task automatic run_binv_unexpected();
    int guard;
    int reports_before;
    respond_delay      = 60;
    answer_dat_percent = 0;
    first_delay.delete();
    add_job(make_job(slot_agent(2), FMT_EX, TGT_OWNER, SNP_UNIQUE, 0, 33, 0, 0, 0));
    guard = 0;
    while (!first_delay.exists(
        slot_agent(2)
    )) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "slot snoop never sent");
    end
    reports_before = unexpected_seen;
    inject_unexpected_rsp(64 + 1, RSP_SNP_RESP);
    inject_unexpected_dat(slot_agent(5));
    inject_unexpected_rsp(2, RSP_SNP_RESP);
    wait_idle();
    if (unexpected_seen - reports_before != 3) begin
      $error("slot responses: %0d unexpected reports, expected 3",
             unexpected_seen - reports_before);
      error_count++;
    end
    respond_delay      = 6;
    answer_dat_percent = 30;
  endtask

  task automatic run_meeting_responses();
    int guard;
    // The owner's answer and a stray data event for the same tracker meet in
    // one cycle: the answer counts and the data event is unexpected. The
    // core's own late answer then finds no job and is reported as well.
    respond_delay      = 60;
    answer_dat_percent = 0;
    first_delay.delete();
    add_job(make_job(45, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 14, 0, 0, 0));
    guard = 0;
    while (!first_delay.exists(
        45
    )) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "owner snoop never sent");
    end
    @(posedge clk);
    #1;
    inject_rsp        = '0;
    inject_rsp.txn_id = 8'd45;
    inject_rsp.opcode = RSP_SNP_RESP;
    inject_rsp.resp   = ST_SC;
    inject_rsp_valid  = 1'b1;
    inject_dat        = '0;
    inject_dat.agent  = agent_t'(45);
    inject_dat.kind   = DEV_SNOOP_DATA;
    inject_dat_valid  = 1'b1;
    unexpected_seen   = 0;
    wait_idle();
    if (unexpected_seen != 2) begin
      $error("meeting responses: %0d unexpected reports, expected 2", unexpected_seen);
      error_count++;
    end
    respond_delay      = 6;
    answer_dat_percent = 30;
  endtask

  // A stray response and stray data in one cycle are both reported
  task automatic run_unexpected_together();
    int together_before;
    wait_idle();
    @(posedge clk);
    #1;
    inject_rsp        = '0;
    inject_rsp.src_id = 7'd19;
    inject_rsp.txn_id = 8'd50;
    inject_rsp.opcode = RSP_SNP_RESP_FWDED;
    inject_rsp_valid  = 1'b1;
    inject_dat        = '0;
    inject_dat.agent  = agent_t'(51);
    inject_dat.kind   = DEV_SNOOP_DATA;
    inject_dat_valid  = 1'b1;
    unexpected_seen   = 0;
    together_before   = unexpected_together;
    wait_idle();
    if (unexpected_seen != 2 || unexpected_together - together_before != 1) begin
      $error("stray response and data together: %0d reports, %0d in one cycle", unexpected_seen,
             unexpected_together - together_before);
      error_count++;
    end
  endtask

  task automatic run_same_cycle();
    // Two jobs answered in one cycle and a targetless job accepted with them
    respond_delay      = 0;
    answer_dat_percent = 50;
    add_job(make_job(40, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 10, 0, 0, 0));
    add_job(make_job(41, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 11, 0, 0, 0));
    add_job(make_job(42, FMT_INV, TGT_ALL, SNP_INVALIDATE, 66, 0, 0, 0, 0));
    add_job(make_job(43, FMT_SH2, TGT_ALL, SNP_INVALIDATE, 66, 12, 13, 0, 0));
    wait_idle();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic run_random();
    int added;
    added = 0;
    while (added < RandomJobs) begin
      @(negedge clk);
      if (cycle % 500 == 0) begin
        ready_percent      = $urandom_range(30, 100);
        respond_delay      = $urandom_range(0, 30);
        answer_dat_percent = $urandom_range(0, 60);
      end
      if (job_queue.size() < 3 && $urandom_range(99) < 40) begin
        int agent;
        agent = random_agent();
        if (!agent_in_use(agent)) begin
          add_job(random_job(agent));
          added++;
        end
      end
      if ($urandom_range(999) < 5) begin
        int agent;
        agent = random_agent();
        if (!agent_in_use(agent) && !inject_rsp_valid) begin
          inject_unexpected_rsp(agent_txn(agent), RSP_SNP_RESP);
        end
      end
      // The offline mask changes only while no job is held
      if (jobs.size() == 0 && job_queue.size() == 0 && $urandom_range(99) < 20) begin
        csr_offline_mask = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
      end
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n               = 1'b0;
    error_count         = 0;
    cycle               = 0;
    idle_cycles         = 0;
    occupied            = 0;
    ready_percent       = 100;
    respond_delay       = 6;
    answer_dat_percent  = 30;
    snoops_seen         = 0;
    dones_seen          = 0;
    unexpected_sent     = 0;
    unexpected_seen     = 0;
    unexpected_together = 0;
    inject_rsp_valid    = 1'b0;
    inject_dat_valid    = 1'b0;
    inject_rsp          = '0;
    inject_dat          = '0;
    trk_snp_job_valid   = 1'b0;
    trk_snp_job         = '0;
    csr_offline_mask    = '0;
    do_reset();

    // A job offered in the first cycle after reset
    add_job(make_job(0, FMT_SH2, TGT_ALL, SNP_INVALIDATE, 1, 2, 3, 0, 0));
    wait_idle();

    run_formats();
    run_offline();
    run_round_robin();
    run_unexpected();
    run_binv();
    run_binv_unexpected();
    run_meeting_responses();
    run_unexpected_together();
    run_same_cycle();

    // Reset with jobs in flight
    ready_percent = 50;
    respond_delay = 20;
    for (int index = 0; index < 6; index++) add_job(random_job(index));
    repeat (15) @(posedge clk);
    do_reset();
    add_job(make_job(5, FMT_SH1, TGT_ALL, SNP_INVALIDATE, 1, 2, 0, 0, 0));
    wait_idle();

    run_random();

    $display("snoops %0d, completions %0d, unexpected %0d", snoops_seen, dones_seen,
             unexpected_seen);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
