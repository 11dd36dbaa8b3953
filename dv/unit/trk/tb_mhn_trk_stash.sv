// ============================================================================
// tb_mhn_trk_stash.sv : Directed test of the stash flows of mhn_trk
// ============================================================================

module tb_mhn_trk_stash;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam node_id_t HomeId = node_id_t'(7'd97);
  localparam node_id_t IoId = node_id_t'(7'd66);
  localparam int DirLatency = 4;
  localparam int SnoopLatency = 6;
  localparam int DataLatency = 3;
  localparam int ReadLatency = 5;
  localparam int BrespLatency = 5;
  localparam int StepLimit = 400;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  req_trk_alloc_t                 req_trk_alloc;
  logic            [ NUM_TRK-1:0] trk_req_free;
  logic                           trk_req_rsp_ready;
  logic                           rsp_out_valid;
  rsp_flit_t                      rsp_out_flit;
  logic                           rsp_in_valid;
  logic                           rsp_in_ready;
  rsp_flit_t                      rsp_in_flit;
  logic                           trk_dir_req_valid;
  trk_dir_req_t                   trk_dir_req;
  logic                           dir_trk_req_ready;
  logic                           trk_dir_kill;
  logic                           dir_trk_rsp_valid;
  dir_trk_rsp_t                   dir_trk_rsp;
  trk_lock_t                      trk_dir_lock         [NUM_LOCK];
  logic            [NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                      binv_dir_pin         [NUM_BINV];
  logic                           trk_snp_job_valid;
  trk_snp_job_t                   trk_snp_job;
  logic                           snp_trk_done_valid;
  snp_trk_done_t                  snp_trk_done;
  logic                           trk_dat_alloc_valid;
  agent_t                         trk_dat_alloc_agent;
  buf_kind_t                      trk_dat_alloc_kind;
  logic            [DATBUF_W-1:0] dat_trk_alloc_line;
  logic                           trk_dat_send_valid;
  trk_dat_send_t                  trk_dat_send;
  logic                           trk_dat_free_valid;
  logic            [DATBUF_W-1:0] trk_dat_free_line;
  logic                           dat_trk_evt_valid;
  dat_trk_evt_t                   dat_trk_evt;
  trk_idx_t                       dat_trk_rid;
  logic                           stream_last;
  logic                           stream_beat;
  trk_dat_rhdr_t                  trk_dat_rhdr;
  dbid_t                          stream_dbid;
  logic                           trk_dat_amo_valid;
  trk_dat_amo_t                   trk_dat_amo;
  logic                           trk_axi_ar_valid;
  trk_axi_ar_t                    trk_axi_ar;
  logic                           trk_axi_aw_valid;
  trk_axi_aw_t                    trk_axi_aw;
  logic                           axi_trk_b_valid;
  axi_trk_b_t                     axi_trk_b;
  logic                           trk_csr_unexp_valid;
  unexp_log_t                     trk_csr_unexp;
  logic            [     TRK_W:0] trk_csr_active;
  logic                           csr_stash_en;
  logic            [NUM_CORES-1:0] csr_offline_mask;
  logic                           trk_snp_offer_valid;
  trk_snp_offer_t                 trk_snp_offer;
  logic                           snp_trk_offer_ready;
  logic                           snp_trk_answer_valid;
  snp_trk_answer_t                snp_trk_answer;
  logic                           ar_beat_now;
  logic                           ar_beat_last;

  mhn_trk u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strap_node_id         (HomeId),
      .req_trk_alloc         (req_trk_alloc),
      .trk_req_free          (trk_req_free),
      .req_trk_rsp_valid     (1'b0),
      .req_trk_rsp           ('0),
      .trk_req_rsp_ready     (trk_req_rsp_ready),
      .rsp_out_valid         (rsp_out_valid),
      .rsp_out_ready         (1'b1),
      .rsp_out_flit          (rsp_out_flit),
      .rsp_in_valid          (rsp_in_valid),
      .rsp_in_ready          (rsp_in_ready),
      .rsp_in_flit           (rsp_in_flit),
      .trk_dir_req_valid     (trk_dir_req_valid),
      .trk_dir_req           (trk_dir_req),
      .dir_trk_req_ready     (dir_trk_req_ready),
      .trk_dir_kill          (trk_dir_kill),
      .dir_trk_rsp_valid     (dir_trk_rsp_valid),
      .dir_trk_rsp           (dir_trk_rsp),
      .trk_dir_lock          (trk_dir_lock),
      .dir_trk_lost_valid    (1'b0),
      .dir_trk_lost          ('0),
      .dir_trk_purge_valid   (1'b0),
      .dir_trk_purge_set     ('0),
      .dir_trk_purge_core    ('0),
      .dir_binv_start_valid  (1'b0),
      .dir_binv_start        ('0),
      .binv_dir_busy         (binv_dir_busy),
      .binv_dir_pin          (binv_dir_pin),
      .trk_snp_job_valid     (trk_snp_job_valid),
      .trk_snp_job           (trk_snp_job),
      .snp_trk_job_ready     (1'b1),
      .snp_trk_free_jobs     ((SNP_JOB_W + 1)'(NUM_SNP_JOBS)),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .csr_stash_en          (csr_stash_en),
      .csr_offline_mask      (csr_offline_mask),
      .trk_snp_offer_valid   (trk_snp_offer_valid),
      .trk_snp_offer         (trk_snp_offer),
      .snp_trk_offer_ready   (snp_trk_offer_ready),
      .snp_trk_answer_valid  (snp_trk_answer_valid),
      .snp_trk_answer        (snp_trk_answer),
      .trk_dat_alloc_valid   (trk_dat_alloc_valid),
      .trk_dat_alloc_agent   (trk_dat_alloc_agent),
      .trk_dat_alloc_kind    (trk_dat_alloc_kind),
      .dat_trk_alloc_ready   (1'b1),
      .dat_trk_alloc_line    (dat_trk_alloc_line),
      .trk_dat_send_valid    (trk_dat_send_valid),
      .trk_dat_send          (trk_dat_send),
      .dat_trk_send_ready    (1'b1),
      .trk_dat_free_valid    (trk_dat_free_valid),
      .trk_dat_free_line     (trk_dat_free_line),
      .dat_trk_evt_valid     (dat_trk_evt_valid),
      .dat_trk_evt           (dat_trk_evt),
      .dat_trk_rid           (dat_trk_rid),
      .dat_trk_rlast         (stream_last),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .trk_dat_rdbid         (stream_dbid),
      .dat_trk_rbeat_valid   (stream_beat),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_ready     (1'b0),
      .dat_trk_amo_done_valid(1'b0),
      .dat_trk_amo_done_trk  ('0),
      .trk_axi_ar_valid      (trk_axi_ar_valid),
      .trk_axi_ar            (trk_axi_ar),
      .axi_trk_ar_ready      (1'b1),
      .trk_axi_aw_valid      (trk_axi_aw_valid),
      .trk_axi_aw            (trk_axi_aw),
      .axi_trk_aw_ready      (1'b1),
      .axi_trk_b_valid       (axi_trk_b_valid),
      .axi_trk_b             (axi_trk_b),
      .trk_csr_unexp_valid   (trk_csr_unexp_valid),
      .trk_csr_unexp         (trk_csr_unexp),
      .trk_csr_active        (trk_csr_active)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Logs
  // ==========================================================================

  typedef struct {
    int           cycle;
    trk_dir_req_t req;
  } dir_log_t;

  typedef struct {
    int        cycle;
    rsp_flit_t flit;
  } rsp_log_t;

  typedef struct {
    int       cycle;
    node_id_t tgt;
    txn_id_t  txn;
    dbid_t    dbid;
    cstate_e  resp;
    bit       streamed;
  } data_log_t;

  typedef struct {
    int          cycle;
    trk_axi_aw_t aw;
  } aw_log_t;

  typedef struct {
    int             cycle;
    trk_snp_offer_t offer;
  } offer_log_t;

  int         cycle;
  int         error_count;
  dir_log_t   dir_log   [$];
  rsp_log_t   rsp_log   [$];
  data_log_t  data_log  [$];
  aw_log_t    aw_log    [$];
  offer_log_t offer_log [$];
  int         ar_log    [$];

  function automatic void fail(string text);
    error_count++;
    $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Directory model
  // ==========================================================================

  typedef struct {
    int           due;
    trk_dir_req_t req;
  } dir_item_t;

  state_t    dir_state  [line_t];
  dir_item_t dir_queue  [$];
  int        replay_trk;
  req_op_e   replay_ops [$];

  function automatic state_t state_of(line_t line);
    if (dir_state.exists(line)) return dir_state[line];
    return '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    dir_item_t    item;
    dir_trk_rsp_t response;
    flow_t        flow;
    if (!rst_n) begin
      dir_trk_rsp_valid <= 1'b0;
      dir_trk_rsp       <= '0;
      dir_queue.delete();
    end else begin
      if (trk_dir_kill) begin
        if (dir_queue.size() == 0) fail("kill with no lookup");
        else void'(dir_queue.pop_back());
      end
      if (trk_dir_req_valid && dir_trk_req_ready) begin
        item.due = cycle + DirLatency;
        item.req = trk_dir_req;
        dir_queue.push_back(item);
        dir_log.push_back('{cycle: cycle, req: trk_dir_req});
      end
      dir_trk_rsp_valid <= 1'b0;
      if (dir_queue.size() != 0 && dir_queue[0].due <= cycle) begin
        item = dir_queue.pop_front();
        response = '0;
        response.trk = item.req.trk;
        response.loc = '{valid: 1'b1, in_vic: 1'b0, index: '0};
        response.prior = state_of(item.req.line);
        response.hit = (response.prior.fmt != FMT_INV);
        if (item.req.op == DIR_OP_LOOKUP && replay_trk == int'(item.req.trk) &&
            replay_ops.size() != 0 && replay_ops[0] == item.req.opcode) begin
          void'(replay_ops.pop_front());
          response.result = DIR_RES_REPLAY;
        end else if (item.req.op == DIR_OP_LOOKUP) begin
          flow = flow_decode(item.req.opcode, response.prior, item.req.src_id);
          response.flow = flow;
          response.result = DIR_RES_DONE;
          dir_state[item.req.line] = flow.next;
        end else begin
          response.result = DIR_RES_DONE;
          dir_state[item.req.line] = item.req.state;
        end
        dir_trk_rsp_valid <= 1'b1;
        dir_trk_rsp       <= response;
      end
    end
  end

  // ==========================================================================
  // Snoop engine, data buffer and memory models
  // ==========================================================================

  typedef struct {
    int     due;
    agent_t agent;
    int     kind;
  } event_t;

  localparam int EvSnoopDone = 0;
  localparam int EvWriteData = 1;
  localparam int EvBresp = 2;
  localparam int EvRead = 3;

  event_t        events     [$];
  logic [DATBUF_W-1:0] next_line;
  int            beat_trk;
  int            beat_number;
  int            beats      [$];

  function automatic void schedule(int due, agent_t agent, int kind);
    event_t item;
    item.due = due;
    item.agent = agent;
    item.kind = kind;
    events.push_back(item);
  endfunction

  assign dat_trk_alloc_line = next_line;
  assign stream_beat = ar_beat_now && !trk_dat_rhdr.to_buffer;
  assign stream_last = ar_beat_now && ar_beat_last;

  always @(posedge clk or negedge rst_n) begin
    event_t now;
    int     index;
    int     next_beat_trk;
    if (!rst_n) begin
      beat_number        <= 0;
      beat_trk           <= 0;
      snp_trk_done_valid <= 1'b0;
      snp_trk_done       <= '0;
      dat_trk_evt_valid  <= 1'b0;
      dat_trk_evt        <= '0;
      axi_trk_b_valid    <= 1'b0;
      axi_trk_b          <= '0;
      ar_beat_now        <= 1'b0;
      ar_beat_last       <= 1'b0;
      dat_trk_rid        <= '0;
      next_line          <= '0;
      events.delete();
      beats.delete();
    end else begin
      snp_trk_done_valid <= 1'b0;
      dat_trk_evt_valid  <= 1'b0;
      axi_trk_b_valid    <= 1'b0;
      ar_beat_now        <= 1'b0;

      if (trk_snp_job_valid) begin
        schedule(cycle + SnoopLatency, trk_snp_job.agent, EvSnoopDone);
      end
      if (trk_dat_alloc_valid) begin
        next_line <= next_line + 1'b1;
      end
      if (trk_axi_ar_valid) begin
        ar_log.push_back(int'(trk_axi_ar.trk));
        schedule(cycle + ReadLatency, agent_of_trk(trk_axi_ar.trk), EvRead);
      end
      if (trk_axi_aw_valid) begin
        aw_log.push_back('{cycle: cycle, aw: trk_axi_aw});
        if (trk_axi_aw.want_bresp) schedule(cycle + BrespLatency, trk_axi_aw.agent, EvBresp);
      end
      if (rsp_out_valid && rsp_out_flit.opcode == RSP_DBID) begin
        schedule(cycle + DataLatency, agent_of_trk(trk_idx_t'(rsp_out_flit.dbid)), EvWriteData);
      end

      // One snoop result, one buffer event and one BRESP a cycle
      index = 0;
      while (index < events.size()) begin
        now = events[index];
        if (now.due <= cycle && now.kind == EvSnoopDone && !snp_trk_done_valid) begin
          snp_trk_done_valid <= 1'b1;
          snp_trk_done       <= '{agent: now.agent, any_fwded: 1'b0, any_data: 1'b0,
                                  any_dirty: 1'b0, owner_final: ST_I};
          events.delete(index);
        end else if (now.due <= cycle && now.kind == EvWriteData) begin
          dat_trk_evt_valid <= 1'b1;
          dat_trk_evt       <= '{agent: now.agent, kind: DEV_WRITE_DATA, resp: ST_I,
                                 pass_dirty: 1'b0, fwded: 1'b0, err: ERR_OK};
          events.delete(index);
        end else if (now.due <= cycle && now.kind == EvBresp) begin
          axi_trk_b_valid <= 1'b1;
          axi_trk_b       <= '{agent: now.agent, err: ERR_OK};
          events.delete(index);
        end else if (now.due <= cycle && now.kind == EvRead) begin
          beats.push_back(int'(agent_trk(now.agent)));
          events.delete(index);
        end else begin
          index++;
        end
      end

      // Two beats a read, back to back
      if (beat_number == 1) begin
        ar_beat_now  <= 1'b1;
        ar_beat_last <= 1'b1;
        dat_trk_rid  <= trk_idx_t'(beat_trk);
        beat_number  <= 0;
      end else if (beats.size() != 0) begin
        next_beat_trk = beats.pop_front();
        beat_trk     <= next_beat_trk;
        ar_beat_now  <= 1'b1;
        ar_beat_last <= 1'b0;
        dat_trk_rid  <= trk_idx_t'(next_beat_trk);
        beat_number  <= 1;
      end
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (rsp_out_valid) rsp_log.push_back('{cycle: cycle, flit: rsp_out_flit});
      if (trk_dat_send_valid) begin
        data_log.push_back('{cycle: cycle, tgt: trk_dat_send.tgt_id, txn: trk_dat_send.txn_id,
                             dbid: trk_dat_send.dbid, resp: trk_dat_send.resp, streamed: 1'b0});
      end
      if (stream_beat && stream_last) begin
        data_log.push_back('{cycle: cycle, tgt: trk_dat_rhdr.tgt_id, txn: trk_dat_rhdr.txn_id,
                             dbid: stream_dbid, resp: trk_dat_rhdr.resp, streamed: 1'b1});
      end
      if (trk_snp_offer_valid && snp_trk_offer_ready) begin
        offer_log.push_back('{cycle: cycle, offer: trk_snp_offer});
      end
      if (trk_csr_unexp_valid) fail("unexpected flit reported");
      if (trk_dat_amo_valid) fail("atomic run requested");
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic alloc(int trk, req_op_e op, node_id_t src, txn_id_t txn, line_t line,
                       core_id_t tgt);
    req_trk_alloc        <= '0;
    req_trk_alloc.valid  <= 1'b1;
    req_trk_alloc.trk    <= trk_idx_t'(trk);
    req_trk_alloc.opcode <= op;
    req_trk_alloc.src_id <= src;
    req_trk_alloc.txn_id <= txn;
    req_trk_alloc.line   <= line;
    req_trk_alloc.size   <= tgt[5:3];
    req_trk_alloc.amo_op <= amo_op_e'(tgt[2:0]);
    step();
    req_trk_alloc.valid  <= 1'b0;
  endtask

  task automatic answer(int trk, bit accept, txn_id_t txn);
    snp_trk_answer_valid <= 1'b1;
    snp_trk_answer       <= '{trk: trk_idx_t'(trk), accept: accept, txn: txn};
    step();
    snp_trk_answer_valid <= 1'b0;
  endtask

  task automatic comp_ack(node_id_t src, txn_id_t txn, dbid_t dbid);
    rsp_in_valid       <= 1'b1;
    rsp_in_flit        <= '0;
    rsp_in_flit.tgt_id <= HomeId;
    rsp_in_flit.src_id <= src;
    rsp_in_flit.txn_id <= txn;
    rsp_in_flit.opcode <= RSP_COMP_ACK;
    rsp_in_flit.dbid   <= dbid;
    step();
    rsp_in_valid <= 1'b0;
  endtask

  function automatic int find_offer(int trk, int from);
    foreach (offer_log[index]) begin
      if (offer_log[index].cycle >= from && int'(offer_log[index].offer.trk) == trk) return index;
    end
    return -1;
  endfunction

  function automatic int find_rsp(rsp_op_e op, node_id_t tgt, txn_id_t txn, int from);
    foreach (rsp_log[index]) begin
      if (rsp_log[index].cycle >= from && rsp_log[index].flit.opcode == op &&
          rsp_log[index].flit.tgt_id == tgt && rsp_log[index].flit.txn_id == txn) return index;
    end
    return -1;
  endfunction

  function automatic int find_data(node_id_t tgt, txn_id_t txn, int from);
    foreach (data_log[index]) begin
      if (data_log[index].cycle >= from && data_log[index].tgt == tgt &&
          data_log[index].txn == txn) return index;
    end
    return -1;
  endfunction

  function automatic int find_aw(int trk, int from);
    foreach (aw_log[index]) begin
      if (aw_log[index].cycle >= from && aw_log[index].aw.agent == agent_of_trk(trk_idx_t'(trk)))
        return index;
    end
    return -1;
  endfunction

  function automatic int find_lookup(int trk, req_op_e op, int from);
    foreach (dir_log[index]) begin
      if (dir_log[index].cycle >= from && int'(dir_log[index].req.trk) == trk &&
          dir_log[index].req.op == DIR_OP_LOOKUP && dir_log[index].req.opcode == op) return index;
    end
    return -1;
  endfunction

  function automatic int count_lookups(int trk, int from);
    int count = 0;
    foreach (dir_log[index]) begin
      if (dir_log[index].cycle >= from && int'(dir_log[index].req.trk) == trk) count++;
    end
    return count;
  endfunction

  task automatic wait_offer(int trk, int from, output int found);
    int waited = 0;
    found = find_offer(trk, from);
    while (found < 0 && waited < StepLimit) begin
      step();
      waited++;
      found = find_offer(trk, from);
    end
    if (found < 0) fail($sformatf("no offer from tracker %0d", trk));
  endtask

  task automatic wait_data(node_id_t tgt, txn_id_t txn, int from, output int found);
    int waited = 0;
    found = find_data(tgt, txn, from);
    while (found < 0 && waited < StepLimit) begin
      step();
      waited++;
      found = find_data(tgt, txn, from);
    end
    if (found < 0) fail($sformatf("no CompData to %0d with txn %0h", tgt, txn));
  endtask

  task automatic wait_free(int trk);
    int waited = 0;
    step();
    while (!trk_req_free[trk] && waited < StepLimit) begin
      step();
      waited++;
    end
    if (!trk_req_free[trk]) fail($sformatf("tracker %0d does not complete", trk));
  endtask

  task automatic expect_rsp(rsp_op_e op, node_id_t tgt, txn_id_t txn, int from, cstate_e resp,
                            output int found);
    found = find_rsp(op, tgt, txn, from);
    if (found < 0) begin
      fail($sformatf("no %s to %0d with txn %0h", op.name(), tgt, txn));
    end else if (rsp_log[found].flit.err != ERR_OK || rsp_log[found].flit.resp != resp) begin
      fail($sformatf("%s to %0d has resp %s err %s", op.name(), tgt,
                     rsp_log[found].flit.resp.name(), rsp_log[found].flit.err.name()));
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Write stash that goes ahead, for both opcodes and both answers
  task automatic write_stash(int trk, req_op_e op, bit accept, line_t line);
    int       start;
    int       offer;
    int       dbid_rsp;
    int       comp;
    int       data;
    int       aw;
    int       lookup;
    core_id_t target;
    txn_id_t  txn;
    txn_id_t  chosen;
    bit       full;
    full   = (op == REQ_WRITE_UNIQUE_FULL_STASH);
    target = core_id_t'(3 + trk);
    txn    = txn_id_t'(16 + trk);
    chosen = txn_id_t'(48 + trk);
    dir_state[line] = state_t'{fmt: FMT_SH2, sharers: {6'd0, 6'(target), 6'd5}};
    start = cycle;
    $display("write stash %s tracker %0d accept %0b", op.name(), trk, accept);
    alloc(trk, op, IoId, txn, line, target);
    wait_offer(trk, start, offer);
    if (offer < 0) return;

    lookup = find_lookup(trk, op, start);
    if (lookup < 0 || dir_log[lookup].req.src_id != node_id_t'(target)) begin
      fail("write stash lookup is not made from its target");
    end
    expect_rsp(RSP_DBID, IoId, txn, start, ST_I, dbid_rsp);
    expect_rsp(RSP_COMP, IoId, txn, start, ST_I, comp);
    if (comp >= 0 && rsp_log[comp].cycle >= offer_log[offer].cycle) fail("offer before Comp");
    if (offer_log[offer].offer.tgt != target || offer_log[offer].offer.line != line) begin
      fail("offer names the wrong target or line");
    end
    aw = find_aw(trk, start);
    if (full && aw >= 0) fail("full write stash wrote memory before its answer");
    if (!full && (aw < 0 || aw_log[aw].cycle > rsp_log[comp].cycle)) begin
      fail("partial write stash sent Comp before its memory write");
    end
    if (aw >= 0 && aw_log[aw].aw.want_bresp) fail("write stash asked for a BRESP");
    step(3);
    answer(trk, accept, chosen);

    if (accept) begin
      wait_data(node_id_t'(target), chosen, start, data);
      if (data >= 0) begin
        if (data_log[data].resp != (full ? ST_UD : ST_UC)) fail("stash CompData state is wrong");
        if (data_log[data].streamed == full) fail("stash CompData has the wrong source");
        step(2);
        comp_ack(node_id_t'(target), chosen, data_log[data].dbid);
      end
      wait_free(trk);
      if (full && find_aw(trk, start) >= 0) fail("accepted full write stash wrote memory");
      if (state_of(line) != st_ex(target)) fail("entry after accept is not EX(t)");
    end else begin
      wait_free(trk);
      lookup = find_lookup(trk, REQ_EVICT, start);
      if (lookup < 0 || dir_log[lookup].req.src_id != node_id_t'(target)) begin
        fail("declined write stash made no Evict of its target");
      end
      aw = find_aw(trk, start);
      if (aw < 0) fail("declined write stash did not write memory");
      else if (aw_log[aw].aw.want_bresp) fail("declined write stash asked for a BRESP");
      if (find_data(node_id_t'(target), chosen, start) >= 0) fail("CompData after a decline");
      if (state_of(line).fmt != FMT_INV) fail("entry after decline is not INV");
    end
    step(4);
  endtask

  // Write stash that does not go ahead
  task automatic write_plain(int trk, req_op_e op, line_t line, bit disable_en);
    int       start;
    int       lookup;
    int       comp;
    int       aw;
    core_id_t target;
    txn_id_t  txn;
    target = core_id_t'(3 + trk);
    txn    = txn_id_t'(16 + trk);
    dir_state[line] = st_ex(target);
    if (disable_en) csr_stash_en <= 1'b0;
    else csr_offline_mask[target] <= 1'b1;
    start = cycle;
    $display("plain write stash %s tracker %0d", op.name(), trk);
    alloc(trk, op, IoId, txn, line, target);
    wait_free(trk);
    lookup = find_lookup(trk, op_stash_plain(op), start);
    if (lookup < 0 || dir_log[lookup].req.src_id != IoId) fail("plain lookup not made");
    if (find_lookup(trk, op, start) >= 0) fail("write stash went ahead");
    if (find_offer(trk, start) >= 0) fail("plain write sent an offer");
    expect_rsp(RSP_COMP, IoId, txn, start, ST_I, comp);
    aw = find_aw(trk, start);
    if (aw < 0 || !aw_log[aw].aw.want_bresp) fail("plain write did not wait for its BRESP");
    if (state_of(line).fmt != FMT_INV) fail("entry after plain write is not INV");
    csr_stash_en <= 1'b1;
    csr_offline_mask <= '0;
    step(4);
  endtask

  // StashOnce: Comp I, offer, and on accept the read by t
  task automatic stash_once(int trk, req_op_e op, bit accept, line_t line, int wait_for);
    int       start;
    int       comp;
    int       offer;
    int       data;
    int       lookup;
    core_id_t target;
    node_id_t requester;
    txn_id_t  txn;
    txn_id_t  chosen;
    target    = core_id_t'(8 + trk);
    requester = node_id_t'(2);
    txn       = txn_id_t'(32 + trk);
    chosen    = txn_id_t'(64 + trk);
    start     = cycle;
    $display("%s tracker %0d accept %0b", op.name(), trk, accept);
    alloc(trk, op, requester, txn, line, target);
    wait_offer(trk, start, offer);
    if (offer < 0) return;
    if (wait_for >= 0 && !trk_req_free[wait_for]) fail("StashOnce offered ahead of its chain");
    expect_rsp(RSP_COMP, requester, txn, start, ST_I, comp);
    if (comp >= 0 && rsp_log[comp].cycle >= offer_log[offer].cycle) fail("offer before Comp");
    if (count_lookups(trk, start) != 0) fail("StashOnce looked up before its answer");
    if (offer_log[offer].offer.tgt != target) fail("StashOnce offer names the wrong target");
    step(2);
    answer(trk, accept, chosen);
    if (accept) begin
      wait_data(node_id_t'(target), chosen, start, data);
      lookup = find_lookup(trk, op_stash_plain(op), start);
      if (lookup < 0 || dir_log[lookup].req.src_id != node_id_t'(target)) begin
        fail("accepted StashOnce did not look up as the read by its target");
      end
      if (data >= 0) begin
        if (data_log[data].resp != ((op == REQ_STASH_ONCE_UNIQUE) ? ST_UC : ST_SC) &&
            data_log[data].resp != ST_UC) begin
          fail("StashOnce CompData state is wrong");
        end
        step(2);
        comp_ack(node_id_t'(target), chosen, data_log[data].dbid);
      end
      wait_free(trk);
    end else begin
      wait_free(trk);
      if (count_lookups(trk, start) != 0) fail("declined StashOnce made a lookup");
    end
    step(4);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int free_cycles;
    cycle                = 0;
    error_count          = 0;
    replay_trk           = -1;
    rst_n                = 1'b0;
    req_trk_alloc        = '0;
    rsp_in_valid         = 1'b0;
    rsp_in_flit          = '0;
    dir_trk_req_ready    = 1'b1;
    csr_stash_en         = 1'b1;
    csr_offline_mask     = '0;
    snp_trk_offer_ready  = 1'b1;
    snp_trk_answer_valid = 1'b0;
    snp_trk_answer       = '0;
    step(5);
    rst_n <= 1'b1;
    step(5);

    write_stash(0, REQ_WRITE_UNIQUE_FULL_STASH, 1'b1, line_t'(40'h100));
    write_stash(1, REQ_WRITE_UNIQUE_FULL_STASH, 1'b0, line_t'(40'h101));
    write_stash(2, REQ_WRITE_UNIQUE_PTL_STASH, 1'b1, line_t'(40'h102));
    write_stash(3, REQ_WRITE_UNIQUE_PTL_STASH, 1'b0, line_t'(40'h103));
    write_plain(0, REQ_WRITE_UNIQUE_FULL_STASH, line_t'(40'h104), 1'b1);
    write_plain(1, REQ_WRITE_UNIQUE_PTL_STASH, line_t'(40'h105), 1'b0);
    stash_once(2, REQ_STASH_ONCE_UNIQUE, 1'b1, line_t'(40'h106), -1);
    stash_once(3, REQ_STASH_ONCE_SHARED, 1'b0, line_t'(40'h107), -1);

    // A lookup that waits for the port, a REPLAY of the write stash and a
    // REPLAY of its Evict
    dir_trk_req_ready <= 1'b0;
    replay_trk = 1;
    replay_ops = '{REQ_WRITE_UNIQUE_FULL_STASH, REQ_EVICT};
    fork
      begin
        step(6);
        dir_trk_req_ready <= 1'b1;
      end
      write_stash(1, REQ_WRITE_UNIQUE_FULL_STASH, 1'b0, line_t'(40'h108));
    join

    // A StashOnce chained behind a write stash of its line offers only
    // after that stash has completed, and its offer waits for the engine
    fork
      write_stash(0, REQ_WRITE_UNIQUE_FULL_STASH, 1'b0, line_t'(40'h109));
      begin
        step(2);
        snp_trk_offer_ready <= 1'b0;
        stash_once(2, REQ_STASH_ONCE_SHARED, 1'b1, line_t'(40'h109), 0);
      end
      begin
        step(60);
        snp_trk_offer_ready <= 1'b1;
      end
    join

    free_cycles = 0;
    while (trk_req_free != '1 && free_cycles < StepLimit) begin
      step();
      free_cycles++;
    end
    if (trk_req_free != '1) fail("trackers left busy");
    if (replay_ops.size() != 0) fail("a forced REPLAY was not used");
    $display("%0d offers, %0d directory operations, %0d responses, %0d CompData", offer_log.size(),
             dir_log.size(), rsp_log.size(), data_log.size());
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
