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
  localparam int TurnFirstTracker = 32;
  localparam int TurnOffers = 16;
  localparam int TurnAgents = 8;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            trk_snp_job_valid;
  trk_snp_job_t                    trk_snp_job;
  logic                            snp_trk_job_ready;
  logic            [  SNP_JOB_W:0] snp_trk_free_jobs;
  logic                            snp_out_valid;
  logic                            snp_out_ready;
  snp_flit_t                       snp_out_flit;
  logic                            rsp_in_valid;
  rsp_flit_t                       rsp_in_flit;
  logic                            dat_trk_evt_valid;
  dat_trk_evt_t                    dat_trk_evt;
  logic                            snp_trk_done_valid;
  snp_trk_done_t                   snp_trk_done;
  logic            [NUM_CORES-1:0] csr_offline_mask;
  node_id_t                        dat_snp_evt_src_id;
  logic                            snp_trk_evt_valid;
  logic                            snp_csr_unexp_valid;
  unexp_log_t                      snp_csr_unexp;
  logic                            snp_csr_unexp_data_valid;
  unexp_log_t                      snp_csr_unexp_data;
  logic                            trk_snp_offer_valid;
  trk_snp_offer_t                  trk_snp_offer;
  logic                            snp_trk_offer_ready;
  logic                            snp_trk_answer_valid;
  snp_trk_answer_t                 snp_trk_answer;
  logic                            csr_stash_en;
  logic                            snp_csr_stash_offer;
  logic                            snp_csr_stash_accept;
  logic                            snp_csr_stash_decline;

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
      .trk_snp_offer_valid     (trk_snp_offer_valid),
      .trk_snp_offer           (trk_snp_offer),
      .snp_trk_offer_ready     (snp_trk_offer_ready),
      .snp_trk_answer_valid    (snp_trk_answer_valid),
      .snp_trk_answer          (snp_trk_answer),
      .csr_offline_mask        (csr_offline_mask),
      .csr_stash_en            (csr_stash_en),
      .snp_csr_stash_offer     (snp_csr_stash_offer),
      .snp_csr_stash_accept    (snp_csr_stash_accept),
      .snp_csr_stash_decline   (snp_csr_stash_decline),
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

  typedef enum int {
    OFFER_IDLE,
    OFFER_QUEUED,
    OFFER_HELD,
    OFFER_SENT,
    OFFER_ANSWERED
  } offer_phase_e;

  typedef struct {
    offer_phase_e   phase;
    trk_snp_offer_t offer;
    int             intake_cycle;
    int             open_cycle;
  } offer_model_t;

  offer_model_t                   offers               [NUM_TRK];
  trk_snp_offer_t                 offer_queue          [      $];
  bit                             offer_taken;
  int                             offer_valid_percent;
  bit                             stash_auto_answer;
  int                             stash_accept_percent;
  bit                             answer_due;
  snp_trk_answer_t                answer_expected;
  bit                             offer_pulse_due;
  int                             offers_sent;
  int                             offers_dropped;
  int                             stash_accepts;
  int                             stash_declines;
  int                             offer_pulses;
  int                             accept_pulses;
  int                             decline_pulses;
  int                             answer_collisions;
  int                             reset_reports_before;
  string                          test_name;
  int                             max_offer_wait;
  int                             stash_flit_cycles    [      $];
  int                             job_snoop_cycles     [      $];
  job_model_t                     jobs                 [int];
  response_t                      responses            [      $];
  trk_snp_job_t                   job_queue            [      $];
  int                             first_delay          [int];
  int                             error_count;
  int                             cycle;
  int                             idle_cycles;
  int                             occupied;
  int                             ready_percent;
  int                             respond_delay;
  int                             snoops_seen;
  int                             dones_seen;
  int                             unexpected_sent;
  int                             unexpected_seen;
  int                             unexpected_together;
  bit                             unexpected_rsp_now;
  bit                             unexpected_dat_now;
  int                             answer_dat_percent;
  int                             stray_data_percent;
  bit                             answer_hold;
  snp_flit_t                      held_snoops          [      $];
  int                             stray_data_sent;
  int                             unexpected_data_seen;
  logic            [NUM_BINV-1:0] binv_txn_seen;
  logic                           inject_rsp_valid;
  rsp_flit_t                      inject_rsp;
  logic                           inject_dat_valid;
  dat_trk_evt_t                   inject_dat;
  bit                             turn_check;
  int                             stall_offset;
  int                             stall_every;
  bit                             stall_this;
  bit                             stash_shown;
  int                             since_stash;
  int                             stashes_shown;
  int                             offer_gap;
  int                             offer_gap_left;
  bit                             snp_out_shown;
  int                             snp_out_load_cycle;
  int                             job_load_cycles      [      $];
  bit                             job_owed;
  int                             turn_contests;
  int                             offers_behind_job;
  int                             max_jobs_ahead;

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

  function automatic bit allows_data(snp_op_e op);
    return op inside {SNP_ONCE, SNP_SHARED_FWD, SNP_UNIQUE};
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

  // Offer state as the trackers see it, open from the cycle after the SnpStash left
  function automatic bit offer_open_now(int txn);
    if (txn >= NUM_TRK) return 1'b0;
    return offers[txn].phase == OFFER_SENT && cycle >= offers[txn].open_cycle;
  endfunction

  function automatic bit offer_forbidden(int trk);
    return !csr_stash_en || csr_offline_mask[offers[trk].offer.tgt];
  endfunction

  function automatic bit offers_busy();
    foreach (offers[trk]) if (offers[trk].phase != OFFER_IDLE) return 1'b1;
    return offer_queue.size() != 0 || answer_due;
  endfunction

  function automatic rsp_flit_t stash_answer_flit(int txn, rsp_op_e op, int dbid, resp_err_e err);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = NodeId;
    flit.src_id = node_id_t'($urandom_range(63));
    flit.txn_id = txn_id_t'(txn);
    flit.opcode = op;
    flit.dbid   = dbid_t'(dbid);
    flit.resp   = ST_I;
    flit.err    = err;
    return flit;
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

    // SNP out ready, random or one stall keyed to a new SnpStash
    if (snp_out_valid && snp_out_flit.opcode == SNP_STASH && !(stash_shown && !snp_out_ready)) begin
      stashes_shown++;
      since_stash = 0;
      stall_this  = (stall_every == 0) ? 1'($urandom_range(1)) : (stashes_shown % stall_every == 0);
    end else begin
      since_stash++;
    end
    stash_shown = snp_out_valid && snp_out_flit.opcode == SNP_STASH;
    if (stall_offset >= 0) begin
      snp_out_ready <= !(stall_this && since_stash == stall_offset);
    end else begin
      snp_out_ready <= ($urandom_range(99) < ready_percent);
    end

    // An offer stays presented until it is taken
    if (!trk_snp_offer_valid || offer_taken) begin
      bit present;
      if (offer_taken) offer_gap_left = offer_gap;
      offer_taken = 1'b0;
      if (offer_queue.size() == 0) present = 1'b0;
      else if (offer_gap >= 0) present = (offer_gap_left <= 0);
      else present = ($urandom_range(99) < offer_valid_percent);
      if (present) begin
        trk_snp_offer_valid <= 1'b1;
        trk_snp_offer       <= offer_queue[0];
      end else begin
        trk_snp_offer_valid <= 1'b0;
        trk_snp_offer       <= trk_snp_offer_t'($urandom);
        if (offer_gap_left > 0) offer_gap_left--;
      end
    end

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

  // A core's answer to a snoop. Data answers only the snoops that allow it.
  // A snoop that allows none may get stray data ahead of its SnpResp.
  task automatic schedule_answer(snp_flit_t flit);
    response_t answer;
    bit        forward;
    if (answer_hold) begin
      held_snoops.push_back(flit);
      return;
    end
    forward       = flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};
    answer.due    = cycle + 1 + $urandom_range(respond_delay);
    answer.is_dat = allows_data(flit.opcode) && ($urandom_range(99) < answer_dat_percent);
    answer.rsp    = '0;
    answer.evt    = '0;
    if (!allows_data(flit.opcode) && $urandom_range(99) < stray_data_percent) begin
      response_t stray;
      stray.due            = answer.due;
      stray.is_dat         = 1'b1;
      stray.rsp            = '0;
      stray.evt            = '0;
      stray.evt.agent      = agent_t'(txn_agent(flit.txn_id));
      stray.evt.kind       = DEV_SNOOP_DATA;
      stray.evt.resp       = cstate_e'($urandom_range(4));
      stray.evt.pass_dirty = $urandom_range(1);
      stray.evt.fwded      = forward && $urandom_range(1);
      responses.push_back(stray);
      stray_data_sent++;
      answer.due = stray.due + 1 + $urandom_range(respond_delay);
    end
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

  // The target's answer to an offer
  task automatic schedule_stash_answer(snp_flit_t flit);
    response_t answer;
    bit        accept;
    accept = ($urandom_range(99) < stash_accept_percent);
    answer.due = cycle + 1 + $urandom_range(respond_delay);
    answer.is_dat = 1'b0;
    answer.evt = '0;
    answer.rsp = stash_answer_flit(
        flit.txn_id,
        accept ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE,
        accept ? $urandom_range(
            255
        ) : 0,
        ERR_OK
    );
    answer.rsp.src_id = flit.tgt_id;
    responses.push_back(answer);
  endtask

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  function automatic bit job_waiting();
    foreach (jobs[agent]) begin
      if (jobs[agent].first_snoop >= 0 && jobs[agent].sent < jobs[agent].to_send) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit offers_held();
    foreach (offers[trk]) if (offers[trk].phase == OFFER_HELD) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit other_offer_held(int trk);
    foreach (offers[other]) begin
      if (other != trk && offers[other].phase == OFFER_HELD && offers[other].intake_cycle < cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Turn of offers and jobs, checked at every flit that leaves SNP out. A
  // job waits once its first snoop has left, because a job is expanded one
  // target per cycle. A held offer competes from the cycle after its intake.
  function automatic void check_turn();
    int trk;
    int ahead;
    if (snp_out_flit.opcode != SNP_STASH) begin
      job_owed = 1'b0;
      job_load_cycles.push_back(snp_out_load_cycle);
      return;
    end

    trk = snp_out_flit.txn_id;
    if (job_owed) begin
      $error("SnpStash of tracker %0d follows another SnpStash while a job waits", trk);
      error_count++;
    end

    // Job snoops loaded while this offer was held
    ahead = 0;
    if (trk < NUM_TRK && offers[trk].phase == OFFER_HELD) begin
      foreach (job_load_cycles[index]) begin
        if (job_load_cycles[index] > offers[trk].intake_cycle) ahead++;
      end
    end
    if (ahead > 1) begin
      $error("SnpStash of tracker %0d waited behind %0d job snoops", trk, ahead);
      error_count++;
    end
    if (ahead == 1) offers_behind_job++;
    if (ahead > max_jobs_ahead) max_jobs_ahead = ahead;
    job_load_cycles.delete();

    // The flit after this one is a job snoop while a job waits
    job_owed = job_waiting();
    if (job_owed && cycle - snp_out_load_cycle > 1 && other_offer_held(trk)) turn_contests++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (snp_trk_job_ready !== 1'b0 || snp_out_valid !== 1'b0 || snp_trk_done_valid !== 1'b0 ||
          snp_trk_offer_ready !== 1'b0 || snp_trk_answer_valid !== 1'b0 ||
          snp_csr_stash_offer !== 1'b0 || snp_csr_stash_accept !== 1'b0 ||
          snp_csr_stash_decline !== 1'b0) begin
        $error("ready, valid or pulse high in reset");
        error_count++;
      end
      snp_out_shown = 1'b0;
    end else begin
      cycle++;
      idle_cycles++;

      // Answers: one owed from RSP in of the cycle before, else a dropped offer
      // A drop that meets an answer from RSP in can only be seen inside the engine
      if (u_dut.u_offer.offer_drop && u_dut.u_offer.rsp_close) answer_collisions++;
      if (snp_csr_stash_accept) accept_pulses++;
      if (snp_csr_stash_decline) decline_pulses++;
      if (answer_due) begin
        idle_cycles = 0;
        if (snp_trk_answer_valid !== 1'b1 || snp_trk_answer !== answer_expected) begin
          $error("answer %b %p, expected %p", snp_trk_answer_valid, snp_trk_answer,
                 answer_expected);
          error_count++;
        end
        if (snp_csr_stash_accept !== answer_expected.accept ||
            snp_csr_stash_decline !== !answer_expected.accept) begin
          $error("accept pulse %b, decline pulse %b for answer %p", snp_csr_stash_accept,
                 snp_csr_stash_decline, answer_expected);
          error_count++;
        end
        if (answer_expected.accept) stash_accepts++;
        else stash_declines++;
        offers[answer_expected.trk].phase = OFFER_IDLE;
        answer_due = 1'b0;
      end else if (snp_trk_answer_valid) begin
        int trk;
        idle_cycles = 0;
        trk = snp_trk_answer.trk;
        if (offers[trk].phase != OFFER_HELD) begin
          $error("answer %p for tracker %0d, which has no offer waiting", snp_trk_answer, trk);
          error_count++;
        end else if (!offer_forbidden(trk)) begin
          $error("offer of tracker %0d dropped while stashing is allowed", trk);
          error_count++;
        end else if (snp_trk_answer.accept !== 1'b0 || snp_trk_answer.txn !== '0) begin
          $error("dropped offer answered %p", snp_trk_answer);
          error_count++;
        end
        if (snp_csr_stash_accept || snp_csr_stash_decline) begin
          $error("counter pulse for the dropped offer of tracker %0d", trk);
          error_count++;
        end
        offers[trk].phase = OFFER_IDLE;
        offers_dropped++;
      end else if (snp_csr_stash_accept || snp_csr_stash_decline) begin
        $error("accept or decline pulse with no answer");
        error_count++;
      end

      // Offer counter pulse in the cycle after the SnpStash left
      if (snp_csr_stash_offer !== offer_pulse_due) begin
        $error("offer pulse %b, expected %b", snp_csr_stash_offer, offer_pulse_due);
        error_count++;
      end
      if (snp_csr_stash_offer) offer_pulses++;
      offer_pulse_due = 1'b0;

      // Offer handshake
      if (trk_snp_offer_valid && snp_trk_offer_ready) begin
        int trk;
        idle_cycles = 0;
        trk = trk_snp_offer.trk;
        if (offer_queue.size() == 0 || trk_snp_offer !== offer_queue[0] ||
            offers[trk].phase != OFFER_QUEUED) begin
          $error("offer %p taken out of turn", trk_snp_offer);
          error_count++;
        end else begin
          offers[trk].phase        = OFFER_HELD;
          offers[trk].intake_cycle = cycle;
          void'(offer_queue.pop_front());
        end
        offer_taken = 1'b1;
      end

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

      // Load cycle of the flit on SNP out
      if (snp_out_valid && !snp_out_shown) begin
        snp_out_shown      = 1'b1;
        snp_out_load_cycle = cycle - 1;
      end
      if (snp_out_valid && snp_out_ready) begin
        if (turn_check) check_turn();
        snp_out_shown = 1'b0;
      end

      // SnpStash on SNP out
      if (snp_out_valid && snp_out_ready && snp_out_flit.opcode == SNP_STASH) begin
        int trk;
        idle_cycles = 0;
        trk = snp_out_flit.txn_id;
        stash_flit_cycles.push_back(cycle);
        if (trk >= NUM_TRK || offers[trk].phase != OFFER_HELD) begin
          $error("SnpStash %p with no offer waiting", snp_out_flit);
          error_count++;
        end else begin
          trk_snp_offer_t offer;
          offer = offers[trk].offer;
          if (snp_out_flit.tgt_id !== node_id_t'(offer.tgt) || snp_out_flit.src_id !== NodeId ||
              snp_out_flit.addr !== line_address(
                  offer.line
              ) || snp_out_flit.fwd_nid !== '0 || snp_out_flit.fwd_txn_id !== '0) begin
            $error("SnpStash fields %p for offer %p", snp_out_flit, offer);
            error_count++;
          end
          if (offer_forbidden(trk)) begin
            $error("SnpStash of tracker %0d sent while stashing is forbidden", trk);
            error_count++;
          end
          if (cycle - offers[trk].intake_cycle > max_offer_wait) begin
            max_offer_wait = cycle - offers[trk].intake_cycle;
          end
          offers[trk].phase      = OFFER_SENT;
          offers[trk].open_cycle = cycle + 1;
          offers_sent++;
          offer_pulse_due = 1'b1;
          if (stash_auto_answer) schedule_stash_answer(snp_out_flit);
        end
      end

      // SNP out
      if (snp_out_valid && snp_out_ready && snp_out_flit.opcode != SNP_STASH) begin
        int agent;
        int core;
        idle_cycles = 0;
        snoops_seen++;
        job_snoop_cycles.push_back(cycle);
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
      if (rsp_in_valid && offer_open_now(
              rsp_in_flit.txn_id
          ) && rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED, RSP_STASH_ACCEPT,
                                          RSP_STASH_DECLINE}) begin
        // Closes the offer. Only a clean StashAccept is an accept.
        int trk;
        trk = rsp_in_flit.txn_id;
        answer_due = 1'b1;
        answer_expected.trk = trk_idx_t'(trk);
        answer_expected.accept = (rsp_in_flit.opcode == RSP_STASH_ACCEPT) &&
            (rsp_in_flit.err == ERR_OK);
        answer_expected.txn = answer_expected.accept ? txn_id_t'(rsp_in_flit.dbid) : '0;
        unexpected_rsp_now     = !(rsp_in_flit.opcode inside {RSP_STASH_ACCEPT,
                                                              RSP_STASH_DECLINE}) ||
            (rsp_in_flit.err != ERR_OK);
        offers[trk].phase = OFFER_ANSWERED;
      end else if (rsp_in_valid && rsp_in_flit.opcode inside {RSP_STASH_ACCEPT,
                                                              RSP_STASH_DECLINE}) begin
        unexpected_rsp_now = 1'b1;
      end else if (rsp_in_valid && rsp_in_flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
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
        if (jobs.exists(
                agent
            ) && jobs[agent].answered < jobs[agent].sent && allows_data(
                jobs[agent].job.snp_op
            )) begin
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
        unexpected_data_seen++;
        if (unexpected_rsp_now) unexpected_together++;
        if (snp_csr_unexp_data.is_dat !== 1'b1 ||
            snp_csr_unexp_data.src_id !== dat_snp_evt_src_id ||
            snp_csr_unexp_data.txn_id !== txn_id_t'(agent_txn(
                dat_trk_evt.agent
            )) || snp_csr_unexp_data.opcode !==
                (dat_trk_evt.fwded ? 4'(DAT_SNP_RESP_DATA_FWDED) : 4'(DAT_SNP_RESP_DATA))) begin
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

      if (jobs.size() == 0 && job_queue.size() == 0 && !offers_busy()) idle_cycles = 0;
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
           inject_rsp_valid || inject_dat_valid || offers_busy()) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "%0d jobs and some offers did not drain", jobs.size());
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
    trk_snp_offer_valid = 1'b0;
    inject_rsp_valid = 1'b0;
    inject_dat_valid = 1'b0;
    rst_n = 1'b1;
    jobs.delete();
    job_queue.delete();
    responses.delete();
    held_snoops.delete();
    offer_queue.delete();
    foreach (offers[trk]) offers[trk].phase = OFFER_IDLE;
    offer_taken     = 1'b0;
    answer_due      = 1'b0;
    offer_pulse_due = 1'b0;
    // The counters are cleared with the slice
    offer_pulses    = 0;
    accept_pulses   = 0;
    decline_pulses  = 0;
    occupied        = 0;
    cycle           = 0;
  endtask

  task automatic add_offer(int trk, int tgt);
    trk_snp_offer_t offer;
    offer.trk = trk_idx_t'(trk);
    offer.tgt = core_id_t'(tgt);
    offer.line = line_t'({$urandom, $urandom});
    offers[trk].phase = OFFER_QUEUED;
    offers[trk].offer = offer;
    offer_queue.push_back(offer);
  endtask

  task automatic wait_offer(int trk, offer_phase_e phase);
    int guard;
    guard = 0;
    while (offers[trk].phase != phase || (phase == OFFER_SENT && !offer_open_now(
        trk
    ))) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit)
        $fatal(1, "offer of tracker %0d never reached %s", trk, phase.name());
    end
  endtask

  // Flits queued here leave on RSP in one a cycle from the next falling edge
  task automatic send_rsp(rsp_flit_t flit);
    response_t answer;
    answer.due    = cycle;
    answer.is_dat = 1'b0;
    answer.rsp    = flit;
    answer.evt    = '0;
    responses.push_back(answer);
  endtask

  task automatic expect_reports(string name, int first_report, int count);
    if (unexpected_seen - first_report != count) begin
      $error("%s: %0d unexpected reports, expected %0d", name, unexpected_seen - first_report,
             count);
      error_count++;
    end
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

  task automatic run_random(int count);
    int added;
    added = 0;
    while (added < count) begin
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
  // Data answers
  // ==========================================================================

  task automatic wait_sent(int agent);
    int guard;
    guard = 0;
    while (!jobs.exists(
        agent
    ) || jobs[agent].sent < jobs[agent].to_send) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "snoops of agent %0d never all sent", agent);
    end
  endtask

  function automatic rsp_flit_t snoop_resp_flit(snp_flit_t flit);
    rsp_flit_t resp;
    resp        = '0;
    resp.tgt_id = NodeId;
    resp.src_id = flit.tgt_id;
    resp.txn_id = flit.txn_id;
    resp.opcode = (flit.opcode == SNP_UNIQUE_FWD) ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
    resp.resp   = ST_I;
    return resp;
  endfunction

  // Both flits of a SnpRespData, as the buffer reports them
  task automatic send_dat(snp_flit_t flit);
    response_t answer;
    answer.due            = cycle;
    answer.is_dat         = 1'b1;
    answer.rsp            = '0;
    answer.evt            = '0;
    answer.evt.agent      = agent_t'(txn_agent(flit.txn_id));
    answer.evt.kind       = DEV_SNOOP_DATA;
    answer.evt.resp       = (flit.opcode == SNP_ONCE) ? ST_UD : ST_I;
    answer.evt.pass_dirty = (flit.opcode != SNP_ONCE);
    answer.evt.fwded      = flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};
    responses.push_back(answer);
    if (!allows_data(flit.opcode)) stray_data_sent++;
  endtask

  // Answers up to count held snoops of an agent, oldest first, or all of
  // them for -1. A snoop that allows no data stays held after data.
  task automatic answer_held(int agent, bit data, int count);
    int index;
    index = 0;
    while (index < held_snoops.size() && count != 0) begin
      if (txn_agent(held_snoops[index].txn_id) != agent) begin
        index++;
        continue;
      end
      if (data) send_dat(held_snoops[index]);
      else send_rsp(snoop_resp_flit(held_snoops[index]));
      count--;
      if (data && !allows_data(held_snoops[index].opcode)) index++;
      else held_snoops.delete(index);
    end
  endtask

  task automatic expect_waiting(int agent);
    if (!jobs.exists(agent) || jobs[agent].complete_cycle >= 0) begin
      $error("job of agent %0d finished before its SnpResp", agent);
      error_count++;
    end
  endtask

  // Stray data of the random phase may reach a later job of its agent that
  // allows data, so there it need not all be reported
  task automatic expect_stray(string name, int reports_before, int stray_before, bit exact);
    int reports;
    int sent;
    reports = unexpected_data_seen - reports_before;
    sent    = stray_data_sent - stray_before;
    if (sent == 0 || reports > sent || (exact && reports != sent) || reports == 0) begin
      $error("%s: %0d unexpected data reports for %0d stray data messages", name, reports, sent);
      error_count++;
    end
  endtask

  // SnpInvalidate of a tracker and of slots, and SnpUniqueFwd of an owner,
  // get data first and their SnpResp twelve cycles later. The coarse job
  // gets its data while its fan-out still runs.
  task automatic run_data_refused();
    int reports_before;
    int stray_before;
    int agents[4];
    reports_before = unexpected_data_seen;
    stray_before   = stray_data_sent;
    agents         = '{3, slot_agent(1), 4, slot_agent(6)};
    ready_percent  = 100;
    add_job(make_job(agents[0], FMT_SH2, TGT_ALL, SNP_INVALIDATE, 70, 10, 11, 0, 0));
    add_job(make_job(agents[1], FMT_SH3, TGT_ALL, SNP_INVALIDATE, 0, 20, 21, 22, 0));
    add_job(make_job(agents[2], FMT_EX, TGT_OWNER, SNP_UNIQUE_FWD, 70, 30, 0, 0, 0));
    for (int index = 0; index < 3; index++) wait_sent(agents[index]);
    ready_percent = 20;
    add_job(make_job(agents[3], FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 0, 0, 0, 0, 16'h0101));
    while (!jobs.exists(agents[3]) || jobs[agents[3]].sent < 2) @(posedge clk);
    foreach (agents[index]) answer_held(agents[index], 1'b1, -1);
    wait_idle_rsp();
    if (jobs[agents[3]].sent == jobs[agents[3]].to_send) begin
      $error("coarse fan-out over before its data came");
      error_count++;
    end
    ready_percent = 100;
    wait_sent(agents[3]);
    answer_held(agents[3], 1'b1, -1);
    wait_idle_rsp();
    repeat (12) @(posedge clk);
    foreach (agents[index]) expect_waiting(agents[index]);
    foreach (agents[index]) answer_held(agents[index], 1'b0, -1);
    wait_idle();
    expect_stray("data before SnpResp", reports_before, stray_before, 1'b1);
  endtask

  // Data with one target left, and a response and data in one cycle
  task automatic run_data_refused_meeting();
    int        reports_before;
    int        stray_before;
    int        agents         [2];
    snp_flit_t snoop;
    reports_before = unexpected_data_seen;
    stray_before   = stray_data_sent;
    agents         = '{5, slot_agent(3)};
    add_job(make_job(agents[0], FMT_SH2, TGT_ALL, SNP_INVALIDATE, 70, 12, 13, 0, 0));
    add_job(make_job(agents[1], FMT_SH2, TGT_ALL, SNP_INVALIDATE, 0, 14, 15, 0, 0));
    foreach (agents[index]) wait_sent(agents[index]);
    foreach (agents[index]) answer_held(agents[index], 1'b0, 1);
    wait_idle_rsp();
    foreach (agents[index]) answer_held(agents[index], 1'b1, 1);
    wait_idle_rsp();
    repeat (12) @(posedge clk);
    foreach (agents[index]) expect_waiting(agents[index]);
    foreach (agents[index]) answer_held(agents[index], 1'b0, -1);
    wait_idle();

    // Three, two and one snoops outstanding when the pair arrives
    add_job(make_job(6, FMT_SH3, TGT_ALL, SNP_INVALIDATE, 70, 16, 17, 18, 0));
    wait_sent(6);
    snoop = held_snoops[0];
    for (int round = 0; round < 3; round++) begin
      answer_held(6, 1'b0, 1);
      send_dat(snoop);
      wait_idle_rsp();
      if (round < 2) expect_waiting(6);
    end
    wait_idle();
    expect_stray("data beside SnpResp", reports_before, stray_before, 1'b1);
  endtask

  // Snoops that allow data are answered by it, also beside a response
  task automatic run_data_taken();
    int reports_before;
    int agents[4];
    reports_before = unexpected_data_seen;
    agents         = '{7, 8, 9, slot_agent(4)};
    add_job(make_job(agents[0], FMT_EX, TGT_OWNER, SNP_ONCE, 66, 40, 0, 0, 0));
    add_job(make_job(agents[1], FMT_EX, TGT_OWNER, SNP_SHARED_FWD, 70, 41, 0, 0, 0));
    add_job(make_job(agents[2], FMT_SH3, TGT_ALL, SNP_UNIQUE, 70, 42, 43, 44, 0));
    add_job(make_job(agents[3], FMT_EX, TGT_OWNER, SNP_UNIQUE, 0, 45, 0, 0, 0));
    foreach (agents[index]) wait_sent(agents[index]);
    foreach (agents[index]) answer_held(agents[index], 1'b1, -1);
    wait_idle();

    add_job(make_job(10, FMT_SH2, TGT_ALL, SNP_UNIQUE, 70, 46, 47, 0, 0));
    add_job(make_job(slot_agent(0), FMT_COARSE, TGT_ALL, SNP_UNIQUE, 0, 0, 0, 0, 16'h0010));
    wait_sent(10);
    wait_sent(slot_agent(0));
    answer_held(10, 1'b0, 1);
    answer_held(10, 1'b1, 1);
    answer_held(slot_agent(0), 1'b1, 2);
    answer_held(slot_agent(0), 1'b0, -1);
    wait_idle();
    if (unexpected_data_seen != reports_before) begin
      $error("data to snoops that allow it: %0d unexpected data reports",
             unexpected_data_seen - reports_before);
      error_count++;
    end
  endtask

  task automatic run_data_answer();
    int reports_before;
    int stray_before;
    answer_hold = 1'b1;
    run_data_refused();
    run_data_refused_meeting();
    run_data_taken();
    answer_hold = 1'b0;
    if (held_snoops.size() != 0) begin
      $error("%0d snoops left unanswered", held_snoops.size());
      error_count++;
    end

    // Random jobs with stray data ahead of many SnpResp
    reports_before     = unexpected_data_seen;
    stray_before       = stray_data_sent;
    stray_data_percent = 40;
    run_random(RandomJobs / 2);
    stray_data_percent = 0;
    expect_stray("random stray data", reports_before, stray_before, 1'b0);
    $display("stray snoop data: %0d sent, %0d reported unexpected", stray_data_sent,
             unexpected_data_seen);
  endtask

  // ==========================================================================
  // Stash offers
  // ==========================================================================

  task automatic run_stash_answers();
    int accepts_before;
    int declines_before;
    stash_auto_answer = 1'b0;
    csr_stash_en      = 1'b1;
    accepts_before    = stash_accepts;
    declines_before   = stash_declines;
    add_offer(3, 17);
    add_offer(9, 63);
    add_offer(0, 0);
    wait_offer(3, OFFER_SENT);
    wait_offer(9, OFFER_SENT);
    wait_offer(0, OFFER_SENT);
    send_rsp(stash_answer_flit(3, RSP_STASH_ACCEPT, 8'h5a, ERR_OK));
    send_rsp(stash_answer_flit(9, RSP_STASH_DECLINE, 0, ERR_OK));
    send_rsp(stash_answer_flit(0, RSP_STASH_ACCEPT, 8'hff, ERR_OK));
    wait_idle();
    if (stash_accepts - accepts_before != 2 || stash_declines - declines_before != 1) begin
      $error("accept and decline: %0d accepts and %0d declines", stash_accepts - accepts_before,
             stash_declines - declines_before);
      error_count++;
    end
  endtask

  task automatic run_stash_dropped();
    int dropped_before;
    int sent_before;
    stash_auto_answer = 1'b1;
    dropped_before    = offers_dropped;
    sent_before       = offers_sent;

    // By the enable bit, then by the offline bit of the target alone
    csr_stash_en      = 1'b0;
    add_offer(4, 20);
    wait_idle();
    csr_stash_en = 1'b1;
    @(negedge clk);
    csr_offline_mask     = '0;
    csr_offline_mask[20] = 1'b1;
    add_offer(5, 20);
    add_offer(6, 21);
    wait_idle();

    // Both bits are read when the offer would be loaded, not at intake
    ready_percent = 0;
    add_job(make_job(40, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 10, 0, 0, 0));
    while (!snp_out_valid) @(posedge clk);
    add_offer(7, 30);
    wait_offer(7, OFFER_HELD);
    repeat (3) @(posedge clk);
    #1;
    csr_stash_en = 1'b0;
    repeat (3) @(posedge clk);
    ready_percent = 100;
    wait_idle();
    ready_percent = 0;
    add_job(make_job(41, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 11, 0, 0, 0));
    while (!snp_out_valid) @(posedge clk);
    add_offer(8, 20);
    wait_offer(8, OFFER_HELD);
    #1;
    csr_stash_en = 1'b1;
    csr_offline_mask[20] = 1'b0;
    repeat (3) @(posedge clk);
    ready_percent = 100;
    wait_idle();

    if (offers_dropped - dropped_before != 3 || offers_sent - sent_before != 2) begin
      $error("dropped offers: %0d dropped and %0d sent, expected 3 and 2",
             offers_dropped - dropped_before, offers_sent - sent_before);
      error_count++;
    end
  endtask

  task automatic run_stash_errors();
    int reports_before;
    int declines_before;
    stash_auto_answer = 1'b0;
    csr_stash_en      = 1'b1;
    reports_before    = unexpected_seen;
    declines_before   = stash_declines;
    add_offer(10, 1);
    add_offer(11, 2);
    add_offer(12, 3);
    add_offer(13, 4);
    wait_offer(13, OFFER_SENT);

    // An answer with an error, and snoop responses to open offers, decline
    send_rsp(stash_answer_flit(10, RSP_STASH_ACCEPT, 8'h33, ERR_DERR));
    send_rsp(stash_answer_flit(11, RSP_SNP_RESP, 0, ERR_OK));
    send_rsp(stash_answer_flit(12, RSP_SNP_RESP_FWDED, 0, ERR_OK));
    // Snoop data is stray and leaves the offer open
    inject_unexpected_dat(13);
    wait_idle_rsp();
    if (!offer_open_now(13)) begin
      $error("snoop data closed the offer of tracker 13");
      error_count++;
    end
    send_rsp(stash_answer_flit(13, RSP_STASH_DECLINE, 0, ERR_NDERR));
    wait_idle();

    // Answers that find no open offer are dropped
    send_rsp(stash_answer_flit(11, RSP_STASH_ACCEPT, 8'h44, ERR_OK));
    send_rsp(stash_answer_flit(14, RSP_STASH_DECLINE, 0, ERR_OK));
    send_rsp(stash_answer_flit(64 + 1, RSP_STASH_ACCEPT, 8'h01, ERR_OK));
    send_rsp(stash_answer_flit(64 + NUM_BINV, RSP_STASH_DECLINE, 0, ERR_OK));
    send_rsp(stash_answer_flit(255, RSP_STASH_ACCEPT, 8'h02, ERR_OK));

    // An offer is not open while its SnpStash waits on SNP out
    ready_percent = 0;
    add_job(make_job(42, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 12, 0, 0, 0));
    while (!snp_out_valid) @(posedge clk);
    add_offer(15, 5);
    wait_offer(15, OFFER_HELD);
    send_rsp(stash_answer_flit(15, RSP_STASH_ACCEPT, 8'h55, ERR_OK));
    wait_idle_rsp();
    ready_percent = 100;
    wait_offer(15, OFFER_SENT);
    send_rsp(stash_answer_flit(15, RSP_STASH_ACCEPT, 8'h56, ERR_OK));
    wait_idle();

    // Four failed answers, one stray data event, six answers to no open offer
    expect_reports("stash errors", reports_before, 11);
    if (stash_declines - declines_before != 4) begin
      $error("stash errors: %0d declines, expected 4", stash_declines - declines_before);
      error_count++;
    end
  endtask

  // A dropped offer meets a run of answers on RSP in
  task automatic run_stash_collision();
    int collisions_before;
    stash_auto_answer = 1'b0;
    collisions_before = answer_collisions;
    for (int offset = 0; offset < 8; offset++) begin
      csr_stash_en = 1'b1;
      for (int trk = 20; trk < 26; trk++) add_offer(trk, trk + offset);
      wait_offer(25, OFFER_SENT);
      wait_offer(24, OFFER_SENT);
      @(posedge clk);
      #1;
      csr_stash_en = 1'b0;
      for (int trk = 20; trk < 26; trk++) begin
        send_rsp(stash_answer_flit(
                 trk, (trk % 2) ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, trk * 3, ERR_OK));
      end
      repeat (offset) @(posedge clk);
      #1;
      add_offer(26, offset);
      wait_idle();
    end
    if (answer_collisions == collisions_before) begin
      $error("no dropped offer met an answer from RSP in");
      error_count++;
    end
  endtask

  // Offers and a long fan-out take turns on SNP out
  task automatic run_stash_share();
    int sent_before;
    int first_stash;
    int last_stash;
    int job_snoops;
    stash_auto_answer   = 1'b1;
    csr_stash_en        = 1'b1;
    ready_percent       = 100;
    offer_valid_percent = 100;
    max_offer_wait      = 0;
    sent_before         = offers_sent;
    stash_flit_cycles.delete();
    job_snoop_cycles.delete();
    add_job(make_job(1, FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 70, 0, 0, 0, 16'hFFFF));
    while (jobs.size() == 0) @(posedge clk);
    repeat (4) @(posedge clk);
    for (int trk = 40; trk < 48; trk++) add_offer(trk, trk);
    wait_idle();
    first_stash = stash_flit_cycles[0];
    last_stash  = stash_flit_cycles[$];
    job_snoops  = 0;
    foreach (job_snoop_cycles[index]) begin
      if (job_snoop_cycles[index] > first_stash && job_snoop_cycles[index] < last_stash) begin
        job_snoops++;
      end
    end
    if (offers_sent - sent_before != 8 || max_offer_wait > 3 || job_snoops < 7) begin
      $error("sharing SNP out: %0d offers sent, longest wait %0d, %0d snoops between offers",
             offers_sent - sent_before, max_offer_wait, job_snoops);
      error_count++;
    end
    offer_valid_percent = 70;
  endtask

  // Offers mixed with jobs under backpressure and changing enables
  task automatic run_stash_mixed();
    int added;
    int offers_added;
    int dropped_before;
    bit pause;
    stash_auto_answer    = 1'b1;
    stash_accept_percent = 50;
    added                = 0;
    offers_added         = 0;
    dropped_before       = offers_dropped;
    pause                = 1'b0;
    while (added < RandomJobs / 2 || offers_added < 400) begin
      @(negedge clk);
      if (cycle % 300 == 0) begin
        ready_percent       = $urandom_range(30, 100);
        respond_delay       = $urandom_range(0, 30);
        answer_dat_percent  = $urandom_range(0, 60);
        offer_valid_percent = $urandom_range(30, 100);
        pause               = 1'b1;
      end

      // Enables change only while no job or offer is held
      if (pause) begin
        if (jobs.size() == 0 && job_queue.size() == 0 && !offers_busy()) begin
          csr_offline_mask = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
          csr_stash_en     = ($urandom_range(99) < 80);
          pause            = 1'b0;
        end
        continue;
      end

      if (job_queue.size() < 3 && $urandom_range(99) < 40) begin
        int agent;
        agent = ($urandom_range(99) < 15) ? slot_agent($urandom_range(NUM_BINV - 1)) :
            $urandom_range(NUM_TRK / 2 - 1);
        if (!agent_in_use(agent)) begin
          add_job(random_job(agent));
          added++;
        end
      end
      if ($urandom_range(99) < 20) begin
        int trk;
        trk = $urandom_range(NUM_TRK / 2, NUM_TRK - 1);
        if (offers[trk].phase == OFFER_IDLE) begin
          add_offer(trk, $urandom_range(63));
          offers_added++;
        end
      end
    end
    wait_idle();
    csr_offline_mask = '0;
    if (offers_dropped - dropped_before < 40) begin
      $error("mixed traffic dropped only %0d offers", offers_dropped - dropped_before);
      error_count++;
    end
  endtask

  function automatic trk_snp_job_t three_target_job(int agent);
    int cores[3];
    cores[0] = $urandom_range(63);
    do cores[1] = $urandom_range(63); while (cores[1] == cores[0]);
    do cores[2] = $urandom_range(63); while (cores[2] == cores[0] || cores[2] == cores[1]);
    return make_job(agent, FMT_SH3, TGT_ALL, SNP_INVALIDATE, 70, cores[0], cores[1], cores[2], 0);
  endfunction

  // One run of back-to-back offers against waiting jobs. SNP out stalls for
  // one cycle at stall_offset cycles after a SnpStash first shows there, on
  // every stall_every-th SnpStash, or on a random half of them when it is 0.
  task automatic run_turn_round(int offset, int every, int gap, bit coarse);
    int guard;
    int contests_before;
    contests_before = turn_contests;
    stall_offset    = offset;
    stall_every     = every;
    offer_gap       = gap;
    offer_gap_left  = 0;
    job_owed        = 1'b0;
    job_load_cycles.delete();
    turn_check = 1'b1;

    if (coarse) begin
      add_job(make_job(0, FMT_COARSE, TGT_ALL, SNP_INVALIDATE, 70, 0, 0, 0, 16'hFFFF));
    end else begin
      for (int agent = 0; agent < 2; agent++) add_job(three_target_job(agent));
    end
    guard = 0;
    while (!job_waiting()) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "no job snoop left SNP out");
    end

    for (int trk = TurnFirstTracker; trk < TurnFirstTracker + TurnOffers; trk++) begin
      add_offer(trk, $urandom_range(63));
    end

    // Three-target jobs are queued until the last offer has left
    guard = 0;
    while (offer_queue.size() != 0 || offers_held()) begin
      @(negedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "offers did not leave SNP out");
      if (!coarse && job_queue.size() < 2) begin
        int agent;
        agent = $urandom_range(TurnAgents - 1);
        if (!agent_in_use(agent)) add_job(three_target_job(agent));
      end
    end
    wait_idle();
    turn_check   = 1'b0;
    stall_offset = -1;
    stall_every  = 1;
    offer_gap    = -1;

    // A stalled SnpStash with the next offer held behind it must occur. With a
    // gap of two cycles the next offer is taken only as the SnpStash leaves.
    if (offset == 0 && gap < 2 && turn_contests == contests_before) begin
      $error("turn round stall %0d every %0d gap %0d coarse %b: no offer met a job after a stall",
             offset, every, gap, coarse);
      error_count++;
    end
  endtask

  // Offers back to back against waiting jobs, with one-cycle stalls on SNP out
  task automatic run_stash_turn();
    int sent_before;
    int rounds;
    stash_auto_answer    = 1'b1;
    stash_accept_percent = 50;
    csr_stash_en         = 1'b1;
    csr_offline_mask     = '0;
    ready_percent        = 100;
    sent_before          = offers_sent;
    rounds               = 0;
    for (int offset = 0; offset < 3; offset++) begin
      for (int every = 0; every < 4; every++) begin
        if (offset > 0 && every != 1) continue;
        for (int gap = 0; gap < 3; gap++) begin
          run_turn_round(offset, every, gap, 1'b1);
          run_turn_round(offset, every, gap, 1'b0);
          rounds += 2;
        end
      end
    end
    $display("turn: %0d rounds, %0d contested turns after a stall, %0d offers behind a job snoop",
             rounds, turn_contests, offers_behind_job);
    if (offers_sent - sent_before != rounds * TurnOffers || max_jobs_ahead != 1) begin
      $error("turn: %0d offers sent of %0d, at most %0d job snoops ahead of an offer",
             offers_sent - sent_before, rounds * TurnOffers, max_jobs_ahead);
      error_count++;
    end
  endtask

  task automatic run_stash_reset();
    stash_auto_answer = 1'b0;
    csr_stash_en      = 1'b1;
    ready_percent     = 100;
    for (int trk = 50; trk < 54; trk++) add_offer(trk, trk - 50);
    wait_offer(53, OFFER_SENT);
    ready_percent = 0;
    add_job(make_job(43, FMT_EX, TGT_OWNER, SNP_ONCE, 66, 13, 0, 0, 0));
    while (!snp_out_valid) @(posedge clk);
    add_offer(54, 9);
    wait_offer(54, OFFER_HELD);
    ready_percent = 100;
    do_reset();

    // Answers to the offers before reset find nothing open
    reset_reports_before = unexpected_seen;
    for (int trk = 50; trk < 55; trk++) begin
      send_rsp(stash_answer_flit(trk, (trk % 2) ? RSP_STASH_ACCEPT : RSP_STASH_DECLINE, trk, ERR_OK
               ));
    end
    wait_idle();
    expect_reports("answers after reset", reset_reports_before, 5);

    // A new offer right after reset
    add_offer(50, 33);
    wait_offer(50, OFFER_SENT);
    send_rsp(stash_answer_flit(50, RSP_STASH_ACCEPT, 8'h77, ERR_OK));
    wait_idle();
  endtask

  task automatic wait_idle_rsp();
    int guard;
    guard = 0;
    while (responses.size() != 0 || inject_rsp_valid || inject_dat_valid || answer_due) begin
      @(posedge clk);
      guard++;
      if (guard > WatchdogLimit) $fatal(1, "responses did not drain");
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic run_stash();
    run_stash_answers();
    run_stash_dropped();
    run_stash_errors();
    run_stash_collision();
    run_stash_share();
    run_stash_turn();
    run_stash_reset();
    run_stash_mixed();
    $display("offers sent %0d, dropped %0d, accepts %0d, declines %0d, collisions %0d",
             offers_sent, offers_dropped, stash_accepts, stash_declines, answer_collisions);
    if (offer_pulses != accept_pulses + decline_pulses) begin
      $error("counter pulses: %0d offers, %0d accepts, %0d declines", offer_pulses, accept_pulses,
             decline_pulses);
      error_count++;
    end
  endtask

  task automatic run_snoop();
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

    run_random(RandomJobs);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n                = 1'b0;
    error_count          = 0;
    cycle                = 0;
    idle_cycles          = 0;
    occupied             = 0;
    ready_percent        = 100;
    respond_delay        = 6;
    answer_dat_percent   = 30;
    stray_data_percent   = 0;
    answer_hold          = 1'b0;
    stray_data_sent      = 0;
    unexpected_data_seen = 0;
    snoops_seen          = 0;
    dones_seen           = 0;
    unexpected_sent      = 0;
    unexpected_seen      = 0;
    unexpected_together  = 0;
    inject_rsp_valid     = 1'b0;
    inject_dat_valid     = 1'b0;
    inject_rsp           = '0;
    inject_dat           = '0;
    trk_snp_job_valid    = 1'b0;
    trk_snp_job          = '0;
    csr_offline_mask     = '0;
    csr_stash_en         = 1'b0;
    trk_snp_offer_valid  = 1'b0;
    trk_snp_offer        = '0;
    offer_valid_percent  = 70;
    stash_auto_answer    = 1'b0;
    stash_accept_percent = 50;
    answer_due           = 1'b0;
    offer_pulse_due      = 1'b0;
    offers_sent          = 0;
    offers_dropped       = 0;
    stash_accepts        = 0;
    stash_declines       = 0;
    offer_pulses         = 0;
    accept_pulses        = 0;
    decline_pulses       = 0;
    answer_collisions    = 0;
    max_offer_wait       = 0;
    turn_check           = 1'b0;
    stall_offset         = -1;
    stall_every          = 1;
    stall_this           = 1'b0;
    stash_shown          = 1'b0;
    since_stash          = 0;
    stashes_shown        = 0;
    offer_gap            = -1;
    offer_gap_left       = 0;
    snp_out_shown        = 1'b0;
    snp_out_load_cycle   = 0;
    job_owed             = 1'b0;
    turn_contests        = 0;
    offers_behind_job    = 0;
    max_jobs_ahead       = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "snoop";
    do_reset();

    // A job offered in the first cycle after reset
    add_job(make_job(0, FMT_SH2, TGT_ALL, SNP_INVALIDATE, 1, 2, 3, 0, 0));
    wait_idle();

    if (test_name == "stash") begin
      run_stash();
    end else if (test_name == "data_answer") begin
      run_data_answer();
    end else begin
      run_snoop();
    end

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
