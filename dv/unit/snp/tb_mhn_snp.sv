// ============================================================================
// tb_mhn_snp.sv : Unit test of the snoop engine
// ============================================================================

module tb_mhn_snp;

  import mhn_pkg::*;

  localparam slice_idx_t SliceIndex = 5'd7;
  localparam node_id_t NodeId = 7'd103;
  localparam int WatchdogLimit = 2000;
  localparam int DoneLatency = 12;
  localparam int RandomJobs = 1500;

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
  logic                          snp_csr_unexp_valid;
  unexp_log_t                    snp_csr_unexp;

  mhn_snp u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .strap_slice_idx    (SliceIndex),
      .strap_node_id      (NodeId),
      .trk_snp_job_valid  (trk_snp_job_valid),
      .trk_snp_job        (trk_snp_job),
      .snp_trk_job_ready  (snp_trk_job_ready),
      .snp_trk_free_jobs  (snp_trk_free_jobs),
      .snp_out_valid      (snp_out_valid),
      .snp_out_ready      (snp_out_ready),
      .snp_out_flit       (snp_out_flit),
      .rsp_in_valid       (rsp_in_valid),
      .rsp_in_flit        (rsp_in_flit),
      .dat_trk_evt_valid  (dat_trk_evt_valid),
      .dat_trk_evt        (dat_trk_evt),
      .snp_trk_done_valid (snp_trk_done_valid),
      .snp_trk_done       (snp_trk_done),
      .csr_offline_mask   (csr_offline_mask),
      .snp_csr_unexp_valid(snp_csr_unexp_valid),
      .snp_csr_unexp      (snp_csr_unexp)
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

  job_model_t   jobs               [int];
  response_t    responses          [$];
  trk_snp_job_t job_queue          [$];
  int           first_delay        [int];
  int           error_count;
  int           cycle;
  int           idle_cycles;
  int           occupied;
  int           ready_percent;
  int           respond_delay;
  int           snoops_seen;
  int           dones_seen;
  int           unexpected_sent;
  int           unexpected_seen;
  bit           unexpected_rsp_now;
  bit           unexpected_dat_now;
  int           answer_dat_percent;
  logic         inject_rsp_valid;
  rsp_flit_t    inject_rsp;
  logic         inject_dat_valid;
  dat_trk_evt_t inject_dat;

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

  function automatic trk_snp_job_t make_job(int trk, fmt_e fmt, snp_tgt_e tgt, snp_op_e op, int req,
                                            int ptr0, int ptr1, int ptr2, logic [15:0] groups);
    trk_snp_job_t job;
    job           = '0;
    job.trk       = trk_idx_t'(trk);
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

  function automatic trk_snp_job_t random_job(int trk);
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
        trk,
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

  function automatic bit trk_in_use(int trk);
    if (jobs.exists(trk)) return 1'b1;
    foreach (job_queue[index]) if (job_queue[index].trk == trk) return 1'b1;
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
    rsp_in_valid      <= 1'b0;
    rsp_in_flit       <= rsp_flit_t'({$urandom, $urandom});
    dat_trk_evt_valid <= 1'b0;
    dat_trk_evt       <= dat_trk_evt_t'($urandom);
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
      answer.evt.trk        = trk_idx_t'(flit.txn_id);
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
        int trk;
        idle_cycles = 0;
        dones_seen++;
        occupied--;
        trk = snp_trk_done.trk;
        if (!jobs.exists(trk)) begin
          $error("done for tracker %0d, which has no job", trk);
          error_count++;
        end else if (jobs[trk].sent != jobs[trk].to_send ||
                     jobs[trk].answered != jobs[trk].to_send) begin
          $error("done for tracker %0d with %0d of %0d snoops sent and %0d answered", trk,
                 jobs[trk].sent, jobs[trk].to_send, jobs[trk].answered);
          error_count++;
          jobs.delete(trk);
        end else begin
          if (snp_trk_done.any_fwded !== jobs[trk].any_fwded ||
              snp_trk_done.any_data !== jobs[trk].any_data ||
              snp_trk_done.any_dirty !== jobs[trk].any_dirty ||
              snp_trk_done.owner_final !== jobs[trk].owner_final) begin
            $error("tracker %0d merge %p, expected fwded %b data %b dirty %b owner %s", trk,
                   snp_trk_done, jobs[trk].any_fwded, jobs[trk].any_data, jobs[trk].any_dirty,
                   jobs[trk].owner_final.name());
            error_count++;
          end
          jobs.delete(trk);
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
        if (jobs.exists(int'(trk_snp_job.trk))) begin
          $error("tracker %0d sent a second job", trk_snp_job.trk);
          error_count++;
        end
        jobs[int'(trk_snp_job.trk)] = model;
        void'(job_queue.pop_front());
        occupied++;
      end

      // SNP out
      if (snp_out_valid && snp_out_ready) begin
        int trk;
        int core;
        idle_cycles = 0;
        snoops_seen++;
        trk  = snp_out_flit.txn_id;
        core = snp_out_flit.tgt_id;
        if (!jobs.exists(trk) || core >= NUM_CORES) begin
          $error("snoop to %0d for tracker %0d, which has no job", core, trk);
          error_count++;
        end else if (!jobs[trk].target[core]) begin
          $error("snoop to core %0d for tracker %0d is not expected", core, trk);
          error_count++;
        end else begin
          trk_snp_job_t job;
          job = jobs[trk].job;
          jobs[trk].target[core] = 1'b0;
          jobs[trk].sent++;
          if (jobs[trk].first_snoop < 0) begin
            jobs[trk].first_snoop = cycle;
            first_delay[trk] = cycle - jobs[trk].accept_cycle;
          end
          if (snp_out_flit.src_id !== NodeId || snp_out_flit.opcode !== job.snp_op ||
              snp_out_flit.addr !== line_address(
                  job.line
              ) || ((job.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) &&
                    (snp_out_flit.fwd_nid !== job.req_id ||
                     snp_out_flit.fwd_txn_id !== job.req_txn))) begin
            $error("snoop fields %p for tracker %0d", snp_out_flit, trk);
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
        int trk;
        trk = rsp_in_flit.txn_id;
        if (jobs.exists(trk) && jobs[trk].answered < jobs[trk].sent) begin
          jobs[trk].answered++;
          if (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED) jobs[trk].any_fwded = 1'b1;
          if (jobs[trk].job.snp_tgt == TGT_OWNER) jobs[trk].owner_final = rsp_in_flit.resp;
        end else begin
          unexpected_rsp_now = 1'b1;
        end
      end
      if (dat_trk_evt_valid && dat_trk_evt.kind == DEV_SNOOP_DATA) begin
        int trk;
        trk = dat_trk_evt.trk;
        if (jobs.exists(trk) && jobs[trk].answered < jobs[trk].sent) begin
          jobs[trk].answered++;
          jobs[trk].any_data = 1'b1;
          if (dat_trk_evt.fwded) jobs[trk].any_fwded = 1'b1;
          if (dat_trk_evt.pass_dirty) jobs[trk].any_dirty = 1'b1;
          if (jobs[trk].job.snp_tgt == TGT_OWNER) jobs[trk].owner_final = dat_trk_evt.resp;
        end else begin
          unexpected_dat_now = 1'b1;
        end
      end

      // Unexpected responses are reported in their cycle, the RSP flit first
      if (snp_csr_unexp_valid !== (unexpected_rsp_now || unexpected_dat_now)) begin
        $error("unexpected report %b, expected %b", snp_csr_unexp_valid,
               unexpected_rsp_now || unexpected_dat_now);
        error_count++;
      end else if (unexpected_rsp_now) begin
        unexpected_seen++;
        if (snp_csr_unexp.is_dat !== 1'b0 || snp_csr_unexp.src_id !== rsp_in_flit.src_id ||
            snp_csr_unexp.txn_id !== rsp_in_flit.txn_id ||
            snp_csr_unexp.opcode !== rsp_in_flit.opcode) begin
          $error("unexpected RSP report %p", snp_csr_unexp);
          error_count++;
        end
      end else if (unexpected_dat_now) begin
        unexpected_seen++;
        if (snp_csr_unexp.is_dat !== 1'b1 || snp_csr_unexp.txn_id !== txn_id_t'(dat_trk_evt.trk)) begin
          $error("unexpected DAT report %p", snp_csr_unexp);
          error_count++;
        end
      end

      // Every finished job completes within a bound
      foreach (jobs[trk]) begin
        if (jobs[trk].complete_cycle < 0 && jobs[trk].sent == jobs[trk].to_send &&
            jobs[trk].answered == jobs[trk].to_send) begin
          jobs[trk].complete_cycle = cycle;
        end
        if (jobs[trk].complete_cycle >= 0 && cycle - jobs[trk].complete_cycle > DoneLatency) begin
          $error("tracker %0d finished at cycle %0d and is not done", trk,
                 jobs[trk].complete_cycle);
          error_count++;
          jobs[trk].complete_cycle = cycle;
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
  task automatic inject_unexpected_rsp(int trk, rsp_op_e op);
    do @(posedge clk); while (inject_rsp_valid);
    #1;
    inject_rsp        = '0;
    inject_rsp.src_id = node_id_t'($urandom_range(63));
    inject_rsp.txn_id = txn_id_t'(trk);
    inject_rsp.opcode = op;
    inject_rsp_valid  = 1'b1;
    unexpected_sent++;
  endtask

  task automatic inject_unexpected_dat(int trk);
    do @(posedge clk); while (inject_dat_valid);
    #1;
    inject_dat       = '0;
    inject_dat.trk   = trk_idx_t'(trk);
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
    inject_dat.trk   = trk_idx_t'(54);
    inject_dat.kind  = DEV_WRITE_DATA;
    inject_dat_valid = 1'b1;
    // A TxnID of a back-invalidation slot has no tracker here
    inject_unexpected_rsp(64 + 3, RSP_SNP_RESP);
    wait_idle();
    if (unexpected_seen != unexpected_sent) begin
      $error("%0d unexpected responses reported of %0d", unexpected_seen, unexpected_sent);
      error_count++;
    end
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
    inject_dat.trk    = trk_idx_t'(45);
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
        int trk;
        trk = $urandom_range(NUM_TRK - 1);
        if (!trk_in_use(trk)) begin
          add_job(random_job(trk));
          added++;
        end
      end
      if ($urandom_range(999) < 5) begin
        int trk;
        trk = $urandom_range(NUM_TRK - 1);
        if (!trk_in_use(trk) && !inject_rsp_valid) begin
          inject_unexpected_rsp(trk, RSP_SNP_RESP);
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
    rst_n              = 1'b0;
    error_count        = 0;
    cycle              = 0;
    idle_cycles        = 0;
    occupied           = 0;
    ready_percent      = 100;
    respond_delay      = 6;
    answer_dat_percent = 30;
    snoops_seen        = 0;
    dones_seen         = 0;
    unexpected_sent    = 0;
    unexpected_seen    = 0;
    inject_rsp_valid   = 1'b0;
    inject_dat_valid   = 1'b0;
    inject_rsp         = '0;
    inject_dat         = '0;
    trk_snp_job_valid  = 1'b0;
    trk_snp_job        = '0;
    csr_offline_mask   = '0;
    do_reset();

    // A job offered in the first cycle after reset
    add_job(make_job(0, FMT_SH2, TGT_ALL, SNP_INVALIDATE, 1, 2, 3, 0, 0));
    wait_idle();

    run_formats();
    run_offline();
    run_round_robin();
    run_unexpected();
    run_meeting_responses();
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
