// ============================================================================
// tb_mhn_dat.sv : Directed and random test of mhn_dat
// ============================================================================

module tb_mhn_dat;
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int NumLines = NUM_DATBUF;
  localparam int RandomJobs = 700;
  localparam int ResetJobs = 200;
  localparam int MaxActiveJobs = 24;
  localparam int WatchdogLimit = 4000;
  localparam node_id_t NodeId = 7'd101;

  // Job kinds
  localparam int JobWriteBack = 0;
  localparam int JobWritePartial = 1;
  localparam int JobMergeSnoop = 2;
  localparam int JobSnoopSend = 3;
  localparam int JobMemorySend = 4;
  localparam int JobStream = 5;
  localparam int JobMergeMemory = 6;
  localparam int JobSlotWrite = 7;
  localparam int JobAtomic = 8;
  localparam int NumJobKinds = 9;

  // Agent numbering: trackers from 0, back-invalidation slots from SlotBase
  localparam int SlotBase = 1 << (AGENT_W - 1);

  typedef logic [DATA_W-1:0] beat_data_t;

  typedef struct {
    trk_idx_t   id;
    beat_data_t data[2];
    logic [1:0] resp[2];
    int         next;
  } r_burst_t;

  typedef struct {
    logic [DATBUF_W-1:0] line;
    beat_data_t          data;
    logic [BE_W-1:0]     strb;
    logic                last;
  } w_beat_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           dat_in_valid;
  logic                           dat_in_ready;
  dat_flit_t                      dat_in_flit;
  logic                           dat_out_valid;
  logic                           dat_out_ready;
  dat_flit_t                      dat_out_flit;
  logic                           m_axi_rvalid;
  logic                           m_axi_rready;
  logic          [  AXI_ID_W-1:0] m_axi_rid;
  logic          [AXI_DATA_W-1:0] m_axi_rdata;
  logic          [           1:0] m_axi_rresp;
  logic                           m_axi_rlast;
  logic                           m_axi_wvalid;
  logic                           m_axi_wready;
  logic          [AXI_DATA_W-1:0] m_axi_wdata;
  logic          [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                           m_axi_wlast;
  logic                           trk_dat_alloc_valid;
  agent_t                         trk_dat_alloc_agent;
  logic                           trk_dat_alloc_operand;
  logic                           dat_trk_alloc_ready;
  logic          [  DATBUF_W-1:0] dat_trk_alloc_line;
  logic                           trk_dat_send_valid;
  trk_dat_send_t                  trk_dat_send;
  logic                           dat_trk_send_ready;
  logic                           trk_dat_free_valid;
  logic          [  DATBUF_W-1:0] trk_dat_free_line;
  logic                           dat_trk_evt_valid;
  dat_trk_evt_t                   dat_trk_evt;
  node_id_t                       dat_snp_evt_src_id;
  node_id_t                       snoop_source           [int];
  trk_idx_t                       dat_trk_rid;
  trk_dat_rhdr_t                  trk_dat_rhdr;
  logic                           dat_trk_rlast;
  dbid_t                          trk_dat_rdbid;
  logic                           dat_trk_rbeat_valid;
  logic                           trk_dat_amo_valid;
  trk_dat_amo_t                   trk_dat_amo;
  logic                           dat_trk_amo_done_valid;
  trk_idx_t                       dat_trk_amo_done_trk;
  logic                           axi_dat_wq_valid;
  logic          [  DATBUF_W-1:0] axi_dat_wq_line;
  logic                           dat_csr_unexp_valid;
  unexp_log_t                     dat_csr_unexp;

  mhn_dat u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strap_node_id         (NodeId),
      .dat_in_valid          (dat_in_valid),
      .dat_in_ready          (dat_in_ready),
      .dat_in_flit           (dat_in_flit),
      .dat_out_valid         (dat_out_valid),
      .dat_out_ready         (dat_out_ready),
      .dat_out_flit          (dat_out_flit),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .trk_dat_alloc_valid   (trk_dat_alloc_valid),
      .trk_dat_alloc_agent   (trk_dat_alloc_agent),
      .trk_dat_alloc_operand (trk_dat_alloc_operand),
      .dat_trk_alloc_ready   (dat_trk_alloc_ready),
      .dat_trk_alloc_line    (dat_trk_alloc_line),
      .trk_dat_send_valid    (trk_dat_send_valid),
      .trk_dat_send          (trk_dat_send),
      .dat_trk_send_ready    (dat_trk_send_ready),
      .trk_dat_free_valid    (trk_dat_free_valid),
      .trk_dat_free_line     (trk_dat_free_line),
      .dat_trk_evt_valid     (dat_trk_evt_valid),
      .dat_trk_evt           (dat_trk_evt),
      .dat_snp_evt_src_id    (dat_snp_evt_src_id),
      .dat_trk_rid           (dat_trk_rid),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .dat_trk_rlast         (dat_trk_rlast),
      .trk_dat_rdbid         (trk_dat_rdbid),
      .dat_trk_rbeat_valid   (dat_trk_rbeat_valid),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_done_valid(dat_trk_amo_done_valid),
      .dat_trk_amo_done_trk  (dat_trk_amo_done_trk),
      .axi_dat_wq_valid      (axi_dat_wq_valid),
      .axi_dat_wq_line       (axi_dat_wq_line),
      .dat_csr_unexp_valid   (dat_csr_unexp_valid),
      .dat_csr_unexp         (dat_csr_unexp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Test state
  // ==========================================================================

  int                           error_count;
  int                           cycle;
  int                           idle_cycles;
  int                           active_jobs;
  int                           finished_jobs;
  int                           out_percent;
  int                           w_percent;
  int                           in_percent;
  int                           r_percent;
  int                           event_count;
  int                           stream_beats;
  int                           rbeat_pulses;
  int                           rbeat_last_pulses;
  bit                           out_hold;
  int                           send_beats;
  int                           w_beats;
  int                           unexp_count;
  int                           atomic_count;
  bit                           atomic_allocating;

  // Line model: final contents, which do not depend on arrival order
  logic          [         7:0] model_data        [NumLines] [2] [BE_W];
  bit                           model_written     [NumLines] [2] [BE_W];
  bit                           model_full        [NumLines] [2];
  bit                           model_owned       [NumLines];
  int                           model_writes      [NumLines];

  // Tracker side
  bit                           trk_busy          [ NUM_TRK];
  bit                           slot_busy         [NUM_BINV];
  bit                           txn_busy          [     256];
  trk_dat_rhdr_t                rhdr_table        [ NUM_TRK];
  dbid_t                        rdbid_table       [ NUM_TRK] [2];
  agent_t                       alloc_requests    [       $];
  bit                           alloc_operand     [       $];
  int                           alloc_result      [int];
  trk_dat_send_t                send_queue        [       $];
  int                           send_done         [int];
  logic          [DATBUF_W-1:0] free_queue        [       $];
  logic          [DATBUF_W-1:0] wq_queue          [       $];
  trk_dat_amo_t                 amo_queue         [       $];
  bit                           amo_busy          [ NUM_TRK];
  int                           wq_done           [int];

  // Channel pools
  dat_flit_t                    in_pool           [       $];
  r_burst_t                     r_pool            [       $];

  // Expectations
  dat_trk_evt_t                 event_expected    [int];
  bit                           event_seen        [int];
  dat_flit_t                    out_expected      [int];
  w_beat_t                      w_expected        [       $];
  unexp_log_t                   unexp_expected    [       $];

  assign trk_dat_rhdr  = rhdr_table[dat_trk_rid];
  assign trk_dat_rdbid = rdbid_table[dat_trk_rid][dat_trk_rlast];

  function automatic beat_data_t random_data();
    beat_data_t value;
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [BE_W-1:0] random_be();
    int choice;
    choice = $urandom_range(9);
    if (choice == 0) return '0;
    if (choice == 1) return '1;
    return {$urandom, $urandom} & {$urandom, $urandom};
  endfunction

  function automatic resp_err_e axi_err(logic [1:0] resp);
    case (resp)
      2'b10:   return ERR_DERR;
      2'b11:   return ERR_NDERR;
      default: return ERR_OK;
    endcase
  endfunction

  function automatic int event_key(agent_t agent, dat_evt_e kind);
    return int'(agent) * 4 + int'(kind);
  endfunction

  function automatic agent_t slot_agent(int slot);
    return agent_t'(SlotBase + slot);
  endfunction

  // Snoop TxnID of an agent: the tracker index, or 64 plus the slot
  function automatic txn_id_t agent_txn(agent_t agent);
    if (int'(agent) >= SlotBase) return txn_id_t'(64 + int'(agent) - SlotBase);
    return txn_id_t'(agent);
  endfunction

  function automatic int out_key(txn_id_t txn, logic data_id);
    return int'(txn) * 2 + int'(data_id);
  endfunction

  // Bytes without be carry no defined data
  function automatic bit flit_differs(dat_flit_t seen, dat_flit_t expected);
    dat_flit_t masked;
    masked = seen;
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      if (!expected.be[byte_index]) begin
        masked.data[byte_index*8+:8] = expected.data[byte_index*8+:8];
      end
    end
    return masked !== expected;
  endfunction

  // ==========================================================================
  // Atomic reference
  // ==========================================================================

  function automatic trk_dat_amo_t random_atomic(trk_idx_t trk);
    trk_dat_amo_t amo;
    logic [5:0] address;
    amo.trk    = trk;
    amo.opcode = req_op_e'(int'(REQ_ATOMIC_STORE) + $urandom_range(3));
    if (amo.opcode == REQ_ATOMIC_COMPARE) begin
      amo.size = amo_size_t'($urandom_range(4, 1));
    end else begin
      amo.size = amo_size_t'($urandom_range(3));
    end
    amo.amo_op       = amo_op_e'($urandom_range(7));
    address          = 6'($urandom_range(63)) & ~6'((1 << amo.size) - 1);
    amo.data_id      = address[5];
    amo.offset       = address[4:0];
    amo.old_line     = '0;
    amo.operand_line = '0;
    return amo;
  endfunction

  // Bytes of the operand flit: the operand, or the compare and swap values
  function automatic logic [BE_W-1:0] operand_mask(trk_dat_amo_t amo);
    int bytes;
    int first;
    bytes = 1 << amo.size;
    first = int'(amo.offset);
    if (amo.opcode == REQ_ATOMIC_COMPARE) begin
      bytes = bytes * 2;
      first = first & ~(bytes - 1);
    end
    return BE_W'(((64'd1 << bytes) - 1) << first);
  endfunction

  // New beat from the values of the specification, and the addressed bytes
  function automatic void atomic_reference(trk_dat_amo_t amo, beat_data_t old_beat,
                                           beat_data_t operand_beat, output beat_data_t new_beat,
                                           output logic [BE_W-1:0] mask);
    int bytes;
    int width;
    int swap_first;
    logic [127:0] old_value;
    logic [127:0] operand_value;
    logic [127:0] swap_value;
    logic [127:0] result;
    logic [127:0] keep;
    logic signed [127:0] old_signed;
    logic signed [127:0] operand_signed;
    bit old_less;

    bytes         = 1 << amo.size;
    width         = bytes * 8;
    swap_first    = int'(amo.offset) ^ bytes;
    old_value     = '0;
    operand_value = '0;
    swap_value    = '0;
    for (int index = 0; index < bytes; index++) begin
      old_value[index*8+:8]     = old_beat[(int'(amo.offset)+index)*8+:8];
      operand_value[index*8+:8] = operand_beat[(int'(amo.offset)+index)*8+:8];
      if (amo.opcode == REQ_ATOMIC_COMPARE) begin
        swap_value[index*8+:8] = operand_beat[(swap_first+index)*8+:8];
      end
    end
    keep           = (width == 128) ? '1 : ((128'd1 << width) - 1);
    old_signed     = $signed(old_value << (128 - width)) >>> (128 - width);
    operand_signed = $signed(operand_value << (128 - width)) >>> (128 - width);

    case (amo.opcode)
      REQ_ATOMIC_SWAP:    result = operand_value;
      REQ_ATOMIC_COMPARE: result = (old_value == operand_value) ? swap_value : old_value;
      default: begin
        case (amo.amo_op)
          AMO_ADD: result = (old_value + operand_value) & keep;
          AMO_CLR: result = old_value & ~operand_value;
          AMO_SET: result = old_value | operand_value;
          AMO_EOR: result = old_value ^ operand_value;
          AMO_SMAX, AMO_SMIN: begin
            old_less = old_signed < operand_signed;
            result   = ((amo.amo_op == AMO_SMAX) == old_less) ? operand_value : old_value;
          end
          default: begin
            old_less = old_value < operand_value;
            result   = ((amo.amo_op == AMO_UMAX) == old_less) ? operand_value : old_value;
          end
        endcase
      end
    endcase

    new_beat = old_beat;
    for (int index = 0; index < bytes; index++) begin
      new_beat[(int'(amo.offset)+index)*8+:8] = result[index*8+:8];
    end
    mask = BE_W'(((64'd1 << bytes) - 1) << amo.offset);
  endfunction

  // ==========================================================================
  // Model updates
  // ==========================================================================

  task automatic model_clear(int line);
    for (int beat = 0; beat < 2; beat++) begin
      model_full[line][beat] = 1'b0;
      for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
        model_written[line][beat][byte_index] = 1'b0;
      end
    end
  endtask

  // Write data sits on top, whatever the order of arrival
  task automatic model_write(int line, int beat, beat_data_t data, logic [BE_W-1:0] be);
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      if (be[byte_index]) begin
        model_data[line][beat][byte_index]    = data[byte_index*8+:8];
        model_written[line][beat][byte_index] = 1'b1;
      end
    end
  endtask

  task automatic model_fill(int line, int beat, beat_data_t data);
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      if (!model_written[line][beat][byte_index]) begin
        model_data[line][beat][byte_index] = data[byte_index*8+:8];
      end
    end
    model_full[line][beat] = 1'b1;
  endtask

  function automatic beat_data_t model_beat(int line, int beat);
    beat_data_t value;
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      value[byte_index*8+:8] = model_data[line][beat][byte_index];
    end
    return value;
  endfunction

  function automatic logic [BE_W-1:0] model_strb(int line, int beat);
    logic [BE_W-1:0] value;
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      value[byte_index] = model_full[line][beat] || model_written[line][beat][byte_index];
    end
    return value;
  endfunction

  // ==========================================================================
  // Tracker-side tasks used by the jobs
  // ==========================================================================

  task automatic get_trk(output trk_idx_t trk);
    int pick;
    forever begin
      pick = $urandom_range(NUM_TRK - 1);
      if (!trk_busy[pick]) begin
        trk_busy[pick] = 1'b1;
        trk = trk_idx_t'(pick);
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic get_slot(output agent_t agent);
    int pick;
    forever begin
      pick = $urandom_range(NUM_BINV - 1);
      if (!slot_busy[pick]) begin
        slot_busy[pick] = 1'b1;
        agent = slot_agent(pick);
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic get_txn(output txn_id_t txn);
    int pick;
    forever begin
      pick = $urandom_range(255);
      if (!txn_busy[pick]) begin
        txn_busy[pick] = 1'b1;
        txn = txn_id_t'(pick);
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic alloc_line(agent_t agent, output int line, input bit operand = 1'b0);
    alloc_requests.push_back(agent);
    alloc_operand.push_back(operand);
    while (!alloc_result.exists(int'(agent))) @(posedge clk);
    line = alloc_result[int'(agent)];
    alloc_result.delete(int'(agent));
  endtask

  task automatic wait_cycles(int low, int high);
    repeat ($urandom_range(high, low)) @(posedge clk);
  endtask

  task automatic wait_event(agent_t agent, dat_evt_e kind);
    int key;
    int waited;
    key    = event_key(agent, kind);
    waited = 0;
    while (!event_seen[key]) begin
      @(posedge clk);
      waited++;
      // Directed sequences run with no job counted, so they keep a watchdog of their own
      if (waited > WatchdogLimit) $fatal(1, "no event for agent %0d kind %0d", agent, kind);
    end
    event_seen[key] = 1'b0;
  endtask

  task automatic expect_event(agent_t agent, dat_evt_e kind, cstate_e resp, logic pass_dirty,
                              logic fwded, resp_err_e err);
    dat_trk_evt_t expected;
    expected.agent                         = agent;
    expected.kind                          = kind;
    expected.resp                          = resp;
    expected.pass_dirty                    = pass_dirty;
    expected.fwded                         = fwded;
    expected.err                           = err;
    event_expected[event_key(agent, kind)] = expected;
    event_seen[event_key(agent, kind)]     = 1'b0;
  endtask

  // Two flits of one DAT in message go into the pool, to leave in any order
  task automatic send_in(dat_op_e opcode, agent_t agent, int line, beat_data_t data[2],
                         logic [BE_W-1:0] be[2], cstate_e resp, logic pass_dirty);
    dat_flit_t flit;
    node_id_t  source;
    source = node_id_t'($urandom_range(71));
    if (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_FWDED) begin
      snoop_source[int'(agent)] = source;
    end
    for (int beat = 0; beat < 2; beat++) begin
      flit = '0;
      flit.tgt_id = NodeId;
      flit.src_id     = (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_FWDED) ?
          source : node_id_t'($urandom_range(71));
      flit.opcode = opcode;
      flit.resp = resp;
      flit.pass_dirty = pass_dirty;
      flit.err = ERR_OK;
      flit.data_id = beat[0];
      flit.be = be[beat];
      flit.data = data[beat];
      if (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_FWDED) begin
        flit.txn_id = agent_txn(agent);
        flit.dbid   = '0;
        model_fill(line, beat, data[beat]);
      end else begin
        flit.txn_id = txn_id_t'($urandom);
        flit.dbid   = DBID_W'(agent);
        model_write(line, beat, data[beat], be[beat]);
      end
      in_pool.push_back(flit);
    end
  endtask

  task automatic send_memory(trk_idx_t trk, int line, logic to_buffer, output resp_err_e err);
    r_burst_t burst;
    burst.id   = trk;
    burst.next = 0;
    err        = ERR_OK;
    for (int beat = 0; beat < 2; beat++) begin
      burst.data[beat] = random_data();
      burst.resp[beat] = ($urandom_range(9) == 0) ? 2'($urandom_range(3)) : 2'b00;
      // The worse of the two beats: NDERR over DERR over OK
      if (int'(axi_err(burst.resp[beat])) > int'(err)) begin
        err = axi_err(burst.resp[beat]);
      end
      if (to_buffer) begin
        model_fill(line, beat, burst.data[beat]);
      end
    end
    r_pool.push_back(burst);
    if (!to_buffer) begin
      stream_beats += 2;
      for (int beat = 0; beat < 2; beat++) begin
        dat_flit_t flit;
        flit                                             = '0;
        flit.tgt_id                                      = rhdr_table[trk].tgt_id;
        flit.src_id                                      = NodeId;
        flit.txn_id                                      = rhdr_table[trk].txn_id;
        flit.opcode                                      = DAT_COMP_DATA;
        flit.dbid                                        = rdbid_table[trk][beat];
        flit.resp                                        = rhdr_table[trk].resp;
        flit.pass_dirty                                  = 1'b0;
        flit.err                                         = axi_err(burst.resp[beat]);
        flit.data_id                                     = beat[0];
        flit.be                                          = '1;
        flit.data                                        = burst.data[beat];
        out_expected[out_key(flit.txn_id, flit.data_id)] = flit;
      end
    end
  endtask

  // A buffer send; the expected flits take the line as it is now
  task automatic send_line(trk_idx_t trk, int line, logic free_line, txn_id_t txn);
    trk_dat_send_t send;
    dat_flit_t     flit;
    send.line      = DATBUF_W'(line);
    send.tgt_id    = node_id_t'($urandom_range(71));
    send.txn_id    = txn;
    send.dbid      = DBID_W'(trk);
    send.resp      = cstate_e'($urandom_range(2));
    send.err       = ($urandom_range(7) == 0) ? ERR_DERR : ERR_OK;
    send.free_line = free_line;
    for (int beat = 0; beat < 2; beat++) begin
      flit                                = '0;
      flit.tgt_id                         = send.tgt_id;
      flit.src_id                         = NodeId;
      flit.txn_id                         = send.txn_id;
      flit.opcode                         = DAT_COMP_DATA;
      flit.dbid                           = send.dbid;
      flit.resp                           = send.resp;
      flit.pass_dirty                     = 1'b0;
      flit.err                            = send.err;
      flit.data_id                        = beat[0];
      flit.be                             = model_strb(line, beat);
      flit.data                           = model_beat(line, beat);
      out_expected[out_key(txn, beat[0])] = flit;
    end
    send_done[int'(trk)] = 0;
    send_queue.push_back(send);
    while (send_done[int'(trk)] == 0) @(posedge clk);
    send_done.delete(int'(trk));
  endtask

  task automatic write_line(int line);
    wq_done[line] = 0;
    wq_queue.push_back(DATBUF_W'(line));
    while (wq_done[line] == 0) @(posedge clk);
    wq_done.delete(line);
  endtask

  task automatic free_line(int line);
    free_queue.push_back(DATBUF_W'(line));
    while (model_owned[line]) @(posedge clk);
  endtask

  task automatic wait_out_done(txn_id_t txn);
    while (out_expected.exists(
        out_key(txn, 1'b0)
    ) || out_expected.exists(
        out_key(txn, 1'b1)
    )) begin
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Jobs
  // ==========================================================================

  // A slot takes snoop data and writes it to memory when it is dirty
  task automatic run_slot_job();
    agent_t                agent;
    int                    line;
    int                    slot;
    beat_data_t            data       [2];
    logic       [BE_W-1:0] full_be    [2];
    logic                  pass_dirty;
    cstate_e               resp;

    get_slot(agent);
    slot       = int'(agent) - SlotBase;
    full_be    = '{'1, '1};
    data       = '{random_data(), random_data()};
    pass_dirty = ($urandom_range(3) != 0);
    resp       = ST_I;
    alloc_line(agent, line);
    expect_event(agent, DEV_SNOOP_DATA, resp, pass_dirty, 1'b0, ERR_OK);
    send_in(DAT_SNP_RESP_DATA, agent, line, data, full_be, resp, pass_dirty);
    wait_event(agent, DEV_SNOOP_DATA);
    if (pass_dirty) begin
      write_line(line);
    end
    wait_cycles(0, 3);
    free_line(line);
    slot_busy[slot] = 1'b0;
  endtask

  // Operand and old line in two lines, the ALU run, CompData of the old value
  // from the operand line, and the old line written unless its read failed
  task automatic run_atomic_job(trk_idx_t trk);
    trk_dat_amo_t            amo;
    int                      old_line;
    int                      operand_line;
    beat_data_t              operand      [2];
    beat_data_t              old_data     [2];
    logic         [BE_W-1:0] operand_be   [2];
    logic         [BE_W-1:0] full_be      [2];
    beat_data_t              new_beat;
    beat_data_t              old_beat;
    logic         [BE_W-1:0] mask;
    resp_err_e               err;
    txn_id_t                 txn;
    logic                    from_snoop;

    amo     = random_atomic(trk);
    full_be = '{'1, '1};
    for (int beat = 0; beat < 2; beat++) begin
      operand[beat]    = random_data();
      old_data[beat]   = random_data();
      operand_be[beat] = (beat[0] == amo.data_id) ? operand_mask(amo) : '0;
    end
    // Edge values often, so that carries, signs and equal compares occur
    if ($urandom_range(2) == 0) begin
      for (int index = 0; index < BE_W; index++) begin
        operand[amo.data_id][index*8+:8]  = 8'($urandom_range(1) ? 8'hff : 8'h00);
        old_data[amo.data_id][index*8+:8] = 8'($urandom_range(1) ? 8'h80 : 8'h7f);
      end
    end
    if (amo.opcode == REQ_ATOMIC_COMPARE && $urandom_range(1) == 0) begin
      operand[amo.data_id] = old_data[amo.data_id];
    end

    // One atomic at a time holds a part of its two lines, to avoid a deadlock
    // of atomics that each hold one line
    while (atomic_allocating) @(posedge clk);
    atomic_allocating = 1'b1;
    if ($urandom_range(1) == 0) begin
      alloc_line(trk, operand_line, 1'b1);
      alloc_line(trk, old_line);
    end else begin
      alloc_line(trk, old_line);
      alloc_line(trk, operand_line, 1'b1);
    end
    atomic_allocating = 1'b0;
    amo.old_line      = DATBUF_W'(old_line);
    amo.operand_line  = DATBUF_W'(operand_line);

    err               = ERR_OK;
    from_snoop        = 1'($urandom_range(1));
    expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
    if (from_snoop) begin
      expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
      send_in(DAT_SNP_RESP_DATA, trk, old_line, old_data, full_be, ST_I, 1'b1);
      wait_cycles(0, 6);
      send_in(DAT_NON_COPY_BACK_WR_DATA, trk, operand_line, operand, operand_be, ST_I, 1'b0);
      wait_event(trk, DEV_SNOOP_DATA);
    end else begin
      send_in(DAT_NON_COPY_BACK_WR_DATA, trk, operand_line, operand, operand_be, ST_I, 1'b0);
      rhdr_table[trk]           = '0;
      rhdr_table[trk].to_buffer = 1'b1;
      rhdr_table[trk].line      = DATBUF_W'(old_line);
      send_memory(trk, old_line, 1'b1, err);
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
      wait_event(trk, DEV_MEM_DATA);
    end
    wait_event(trk, DEV_WRITE_DATA);

    // Model: new value into the old line, old value alone in the operand line
    old_beat = model_beat(old_line, amo.data_id);
    atomic_reference(amo, old_beat, model_beat(operand_line, amo.data_id), new_beat, mask);
    for (int index = 0; index < BE_W; index++) begin
      if (mask[index]) begin
        model_data[old_line][amo.data_id][index]     = new_beat[index*8+:8];
        model_data[operand_line][amo.data_id][index] = old_beat[index*8+:8];
      end
      model_written[operand_line][amo.data_id][index]  = mask[index];
      model_written[operand_line][!amo.data_id][index] = 1'b0;
    end
    model_full[operand_line] = '{1'b0, 1'b0};
    amo_busy[trk]            = 1'b1;
    amo_queue.push_back(amo);
    while (amo_busy[trk]) @(posedge clk);
    atomic_count++;

    if (amo.opcode != REQ_ATOMIC_STORE) begin
      get_txn(txn);
      send_line(trk, operand_line, 1'b1, txn);
      model_owned[operand_line] = 1'b0;
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
    end else begin
      free_line(operand_line);
    end
    if (err == ERR_OK) begin
      write_line(old_line);
    end
    wait_cycles(0, 3);
    free_line(old_line);
    trk_busy[trk] = 1'b0;
  endtask

  task automatic run_job(int kind);
    trk_idx_t              trk;
    txn_id_t               txn;
    int                    line;
    beat_data_t            data       [2];
    beat_data_t            other      [2];
    logic       [BE_W-1:0] be         [2];
    logic       [BE_W-1:0] full_be    [2];
    cstate_e               resp;
    resp_err_e             err;
    logic                  pass_dirty;
    logic                  fwded;

    if (kind == JobSlotWrite) begin
      run_slot_job();
      return;
    end

    get_trk(trk);
    full_be = '{'1, '1};
    for (int beat = 0; beat < 2; beat++) begin
      data[beat]  = random_data();
      other[beat] = random_data();
      be[beat]    = random_be();
    end

    if (kind == JobAtomic) begin
      run_atomic_job(trk);
      return;
    end

    if (kind == JobStream) begin
      get_txn(txn);
      rhdr_table[trk].to_buffer = 1'b0;
      rhdr_table[trk].line      = '0;
      rhdr_table[trk].tgt_id    = node_id_t'($urandom_range(71));
      rhdr_table[trk].txn_id    = txn;
      rhdr_table[trk].resp      = cstate_e'($urandom_range(2));
      // Each beat takes its own answer, so the two may differ here
      for (int beat = 0; beat < 2; beat++) begin
        rdbid_table[trk][beat] = ($urandom_range(1) == 0) ? DBID_W'(trk) :
            ack_dbid(ack_idx_t'($urandom_range(NUM_ACK - 1)));
      end
      send_memory(trk, 0, 1'b0, err);
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      trk_busy[trk] = 1'b0;
      return;
    end

    alloc_line(trk, line);

    case (kind)
      JobWriteBack: begin
        resp = ($urandom_range(1) == 0) ? ST_UD : ST_I;
        expect_event(trk, DEV_WRITE_DATA, resp, 1'b0, 1'b0, ERR_OK);
        send_in(DAT_COPY_BACK_WR_DATA, trk, line, data, full_be, resp, 1'b0);
        wait_event(trk, DEV_WRITE_DATA);
        write_line(line);
        wait_cycles(0, 3);
        free_line(line);
      end

      JobWritePartial: begin
        expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
        send_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0);
        wait_event(trk, DEV_WRITE_DATA);
        write_line(line);
        free_line(line);
      end

      JobMergeSnoop: begin
        expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
        expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
        if ($urandom_range(1) == 0) begin
          send_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0);
          wait_cycles(0, 6);
          send_in(DAT_SNP_RESP_DATA, trk, line, other, full_be, ST_I, 1'b1);
        end else begin
          send_in(DAT_SNP_RESP_DATA, trk, line, other, full_be, ST_I, 1'b1);
          wait_cycles(0, 6);
          send_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0);
        end
        wait_event(trk, DEV_WRITE_DATA);
        wait_event(trk, DEV_SNOOP_DATA);
        write_line(line);
        free_line(line);
      end

      JobSnoopSend: begin
        fwded      = 1'($urandom_range(1));
        pass_dirty = 1'($urandom_range(1));
        resp       = fwded ? ST_SC : cstate_e'($urandom_range(1));
        expect_event(trk, DEV_SNOOP_DATA, resp, pass_dirty, fwded, ERR_OK);
        send_in(fwded ? DAT_SNP_RESP_DATA_FWDED : DAT_SNP_RESP_DATA, trk, line, data, full_be, resp,
                pass_dirty);
        wait_event(trk, DEV_SNOOP_DATA);
        if (pass_dirty) begin
          write_line(line);
        end
        get_txn(txn);
        send_line(trk, line, 1'b1, txn);
        model_owned[line] = 1'b0;
        wait_out_done(txn);
        txn_busy[txn] = 1'b0;
      end

      JobMemorySend: begin
        rhdr_table[trk]           = '0;
        rhdr_table[trk].to_buffer = 1'b1;
        rhdr_table[trk].line      = DATBUF_W'(line);
        send_memory(trk, line, 1'b1, err);
        expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
        wait_event(trk, DEV_MEM_DATA);
        get_txn(txn);
        send_line(trk, line, 1'b0, txn);
        if ($urandom_range(1) == 0) begin
          write_line(line);
        end
        wait_cycles(0, 4);
        free_line(line);
        wait_out_done(txn);
        txn_busy[txn] = 1'b0;
      end

      JobMergeMemory: begin
        rhdr_table[trk]           = '0;
        rhdr_table[trk].to_buffer = 1'b1;
        rhdr_table[trk].line      = DATBUF_W'(line);
        expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
        send_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0);
        send_memory(trk, line, 1'b1, err);
        expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
        wait_event(trk, DEV_WRITE_DATA);
        wait_event(trk, DEV_MEM_DATA);
        write_line(line);
        free_line(line);
      end

      default: $fatal(1, "unknown job kind %0d", kind);
    endcase
    trk_busy[trk] = 1'b0;
  endtask

  // ==========================================================================
  // Drivers, each acting on the edge and driving with nonblocking updates
  // ==========================================================================

  // Reservation
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_dat_alloc_valid   <= 1'b0;
      trk_dat_alloc_agent   <= '0;
      trk_dat_alloc_operand <= 1'b0;
    end else begin
      if (trk_dat_alloc_valid && dat_trk_alloc_ready) begin
        void'(alloc_requests.pop_front());
        void'(alloc_operand.pop_front());
        if (model_owned[dat_trk_alloc_line] || model_writes[dat_trk_alloc_line] != 0) begin
          $error("line %0d reserved while in use", dat_trk_alloc_line);
          error_count++;
        end
        model_owned[dat_trk_alloc_line] = 1'b1;
        model_clear(int'(dat_trk_alloc_line));
        alloc_result[int'(trk_dat_alloc_agent)] = int'(dat_trk_alloc_line);
      end
      if (alloc_requests.size() != 0 && $urandom_range(3) != 0) begin
        trk_dat_alloc_valid   <= 1'b1;
        trk_dat_alloc_agent   <= alloc_requests[0];
        trk_dat_alloc_operand <= alloc_operand[0];
      end else begin
        trk_dat_alloc_valid <= 1'b0;
      end
    end
  end

  // Sends, held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_dat_send_valid <= 1'b0;
      trk_dat_send       <= '0;
    end else begin
      if (trk_dat_send_valid && dat_trk_send_ready) begin
        void'(send_queue.pop_front());
        send_done[int'(trk_dat_send.dbid)] = 1;
        if (trk_dat_send.free_line) begin
          model_owned[trk_dat_send.line] = 1'b0;
        end
      end
      if (send_queue.size() != 0) begin
        trk_dat_send_valid <= 1'b1;
        trk_dat_send       <= send_queue[0];
      end else begin
        trk_dat_send_valid <= 1'b0;
      end
    end
  end

  // Free and write pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_dat_free_valid <= 1'b0;
      trk_dat_free_line  <= '0;
      axi_dat_wq_valid   <= 1'b0;
      axi_dat_wq_line    <= '0;
    end else begin
      if (trk_dat_free_valid) begin
        model_owned[trk_dat_free_line] = 1'b0;
      end
      if (axi_dat_wq_valid) begin
        int line;
        line = int'(axi_dat_wq_line);
        model_writes[line]++;
        for (int beat = 0; beat < 2; beat++) begin
          w_beat_t expected;
          expected.line = axi_dat_wq_line;
          expected.data = model_beat(line, beat);
          expected.strb = model_strb(line, beat);
          expected.last = beat[0];
          w_expected.push_back(expected);
        end
        wq_done[line] = 1;
      end
      trk_dat_free_valid <= 1'b0;
      axi_dat_wq_valid   <= 1'b0;
      if (free_queue.size() != 0 && $urandom_range(1) == 0) begin
        trk_dat_free_valid <= 1'b1;
        trk_dat_free_line  <= free_queue.pop_front();
      end
      if (wq_queue.size() != 0 && $urandom_range(1) == 0) begin
        axi_dat_wq_valid <= 1'b1;
        axi_dat_wq_line  <= wq_queue.pop_front();
      end
    end
  end

  // Atomic runs, back to back at times
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_dat_amo_valid <= 1'b0;
      trk_dat_amo       <= '0;
    end else begin
      trk_dat_amo_valid <= 1'b0;
      if (amo_queue.size() != 0 && $urandom_range(1) == 0) begin
        trk_dat_amo_valid <= 1'b1;
        trk_dat_amo       <= amo_queue.pop_front();
      end
    end
  end

  // DAT in: any flit of the pool, so beats cross and interleave
  always @(posedge clk) begin
    if (!rst_n) begin
      dat_in_valid <= 1'b0;
      dat_in_flit  <= '0;
    end else if (!(dat_in_valid && !dat_in_ready)) begin
      if (in_pool.size() != 0 && $urandom_range(99) < in_percent) begin
        int pick;
        pick = $urandom_range(in_pool.size() - 1);
        dat_in_valid <= 1'b1;
        dat_in_flit  <= in_pool[pick];
        in_pool.delete(pick);
      end else begin
        dat_in_valid <= 1'b0;
      end
    end
  end

  // AXI R: bursts of different IDs interleave beat by beat
  int r_current;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rid    <= '0;
      m_axi_rdata  <= '0;
      m_axi_rresp  <= '0;
      m_axi_rlast  <= 1'b0;
      r_current = -1;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        r_pool[r_current].next++;
        if (r_pool[r_current].next == 2) begin
          r_pool.delete(r_current);
        end
        r_current = -1;
      end
      if (r_current < 0 && r_pool.size() != 0 && $urandom_range(99) < r_percent) begin
        r_current = $urandom_range(r_pool.size() - 1);
      end
      if (r_current >= 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= AXI_ID_W'(r_pool[r_current].id);
        m_axi_rdata  <= r_pool[r_current].data[r_pool[r_current].next];
        m_axi_rresp  <= r_pool[r_current].resp[r_pool[r_current].next];
        m_axi_rlast  <= (r_pool[r_current].next == 1);
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  // Backpressure of DAT out and W
  always @(posedge clk) begin
    if (cycle % 400 == 0) begin
      out_percent = $urandom_range(20, 100);
      w_percent   = $urandom_range(20, 100);
      in_percent  = $urandom_range(30, 100);
      r_percent   = $urandom_range(30, 100);
    end
    dat_out_ready <= !out_hold && ($urandom_range(99) < out_percent);
    m_axi_wready  <= ($urandom_range(99) < w_percent);
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      idle_cycles++;

      if (dat_trk_evt_valid) begin
        int key;
        key = event_key(dat_trk_evt.agent, dat_trk_evt.kind);
        idle_cycles = 0;
        event_count++;
        if (!event_expected.exists(key)) begin
          $error("unexpected event agent %0d kind %0d", dat_trk_evt.agent, dat_trk_evt.kind);
          error_count++;
        end else begin
          if (dat_trk_evt !== event_expected[key]) begin
            $error("event agent %0d kind %0d: got %p, expected %p", dat_trk_evt.agent,
                   dat_trk_evt.kind, dat_trk_evt, event_expected[key]);
            error_count++;
          end
          if (dat_trk_evt.kind == DEV_SNOOP_DATA &&
              dat_snp_evt_src_id !== snoop_source[int'(dat_trk_evt.agent)]) begin
            $error("snoop data of agent %0d: source %0d, expected %0d", dat_trk_evt.agent,
                   dat_snp_evt_src_id, snoop_source[int'(dat_trk_evt.agent)]);
            error_count++;
          end
          event_expected.delete(key);
          event_seen[key] = 1'b1;
        end
      end

      if (dat_out_valid && dat_out_ready) begin
        int key;
        key = out_key(dat_out_flit.txn_id, dat_out_flit.data_id);
        idle_cycles = 0;
        if (!out_expected.exists(key)) begin
          $error("unexpected DAT out flit txn %0h data_id %0d", dat_out_flit.txn_id,
                 dat_out_flit.data_id);
          error_count++;
        end else begin
          if (flit_differs(dat_out_flit, out_expected[key])) begin
            $error("DAT out txn %0h data_id %0d: got %p, expected %p", dat_out_flit.txn_id,
                   dat_out_flit.data_id, dat_out_flit, out_expected[key]);
            error_count++;
          end
          out_expected.delete(key);
        end
      end

      if (m_axi_wvalid && m_axi_wready) begin
        idle_cycles = 0;
        w_beats++;
        if (w_expected.size() == 0) begin
          $error("unexpected W beat");
          error_count++;
        end else begin
          w_beat_t expected;
          expected = w_expected.pop_front();
          if (m_axi_wstrb !== expected.strb || m_axi_wlast !== expected.last) begin
            $error("W line %0d: strb %h last %b, expected %h %b", expected.line, m_axi_wstrb,
                   m_axi_wlast, expected.strb, expected.last);
            error_count++;
          end
          for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
            if (expected.strb[byte_index] &&
                m_axi_wdata[byte_index*8+:8] !== expected.data[byte_index*8+:8]) begin
              $error("W line %0d byte %0d: %h, expected %h", expected.line, byte_index,
                     m_axi_wdata[byte_index*8+:8], expected.data[byte_index*8+:8]);
              error_count++;
            end
          end
          if (expected.last) begin
            model_writes[expected.line]--;
          end
        end
      end

      if (dat_trk_amo_done_valid) begin
        idle_cycles = 0;
        if (!amo_busy[dat_trk_amo_done_trk]) begin
          $error("atomic done for tracker %0d with no run", dat_trk_amo_done_trk);
          error_count++;
        end
        amo_busy[dat_trk_amo_done_trk] = 1'b0;
      end

      if (dat_csr_unexp_valid) begin
        idle_cycles = 0;
        unexp_count++;
        if (unexp_expected.size() == 0) begin
          $error("unexpected unexp log src %0d txn %0h", dat_csr_unexp.src_id,
                 dat_csr_unexp.txn_id);
          error_count++;
        end else begin
          unexp_log_t expected;
          expected = unexp_expected.pop_front();
          if (dat_csr_unexp !== expected) begin
            $error("unexp log %p, expected %p", dat_csr_unexp, expected);
            error_count++;
          end
        end
      end

      if (m_axi_rvalid && m_axi_rready) begin
        idle_cycles = 0;
      end
      if (dat_trk_rbeat_valid !== (m_axi_rvalid && m_axi_rready && !trk_dat_rhdr.to_buffer)) begin
        $error("R beat pulse %b, beat taken %b to buffer %b", dat_trk_rbeat_valid,
               m_axi_rvalid && m_axi_rready, trk_dat_rhdr.to_buffer);
        error_count++;
      end
      if (dat_trk_rbeat_valid) begin
        rbeat_pulses++;
        if (dat_trk_rlast) rbeat_last_pulses++;
        if (dat_trk_rlast !== m_axi_rlast || dat_trk_rid !== trk_idx_t'(m_axi_rid)) begin
          $error("R beat pulse names tracker %0d last %b, port has %0d last %b", dat_trk_rid,
                 dat_trk_rlast, m_axi_rid, m_axi_rlast);
          error_count++;
        end
      end
      if (active_jobs == 0) begin
        idle_cycles = 0;
      end
      if (idle_cycles > WatchdogLimit) begin
        $fatal(1, "no progress for %0d cycles with %0d jobs active", idle_cycles, active_jobs);
      end
    end
  end

  // Outputs in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (dat_in_ready !== 1'b0 || dat_out_valid !== 1'b0 || m_axi_rready !== 1'b0 ||
          m_axi_wvalid !== 1'b0 || dat_trk_alloc_ready !== 1'b0 || dat_trk_send_ready !== 1'b0 ||
          dat_trk_evt_valid !== 1'b0 || dat_csr_unexp_valid !== 1'b0 ||
          dat_trk_amo_done_valid !== 1'b0) begin
        $error("valid or ready output high in reset");
        error_count++;
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic clear_model();
    in_pool.delete();
    r_pool.delete();
    alloc_requests.delete();
    alloc_operand.delete();
    atomic_allocating = 1'b0;
    amo_queue.delete();
    alloc_result.delete();
    send_queue.delete();
    send_done.delete();
    free_queue.delete();
    wq_queue.delete();
    wq_done.delete();
    event_expected.delete();
    event_seen.delete();
    out_expected.delete();
    w_expected.delete();
    unexp_expected.delete();
    for (int line = 0; line < NumLines; line++) begin
      model_owned[line]  = 1'b0;
      model_writes[line] = 0;
    end
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      trk_busy[trk]   = 1'b0;
      amo_busy[trk]   = 1'b0;
      rhdr_table[trk] = '0;
      for (int beat = 0; beat < 2; beat++) begin
        rdbid_table[trk][beat] = DBID_W'(trk);
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    for (int txn = 0; txn < 256; txn++) begin
      txn_busy[txn] = 1'b0;
    end
    active_jobs = 0;
  endtask

  task automatic launch_jobs(int count, int kind_low, int kind_high);
    for (int job = 0; job < count; job++) begin
      while (active_jobs >= MaxActiveJobs) @(posedge clk);
      active_jobs++;
      fork
        begin
          run_job($urandom_range(kind_high, kind_low));
          active_jobs--;
          finished_jobs++;
        end
      join_none
      if ($urandom_range(3) == 0) @(posedge clk);
    end
  endtask

  task automatic drain(string phase);
    int limit;
    limit = 0;
    while ((active_jobs != 0 || out_expected.size() != 0 || w_expected.size() != 0) &&
           limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    repeat (20) @(posedge clk);
    if (active_jobs != 0 || out_expected.size() != 0 || w_expected.size() != 0 ||
        event_expected.size() != 0 || in_pool.size() != 0 || r_pool.size() != 0) begin
      $error("%s: not drained: %0d jobs, %0d DAT out, %0d W, %0d events left", phase, active_jobs,
             out_expected.size(), w_expected.size(), event_expected.size());
      error_count++;
    end
  endtask

  task automatic do_reset(int cycles);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Every line reserved, one given back, then all given back
  task automatic directed_reservation();
    int lines[NumLines];
    for (int index = 0; index < NumLines; index++) begin
      trk_busy[index] = 1'b1;
      alloc_line(trk_idx_t'(index), lines[index]);
    end
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b0) begin
      $error("reservation ready with every line owned");
      error_count++;
    end
    free_line(lines[3]);
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b1 || dat_trk_alloc_line !== DATBUF_W'(lines[3])) begin
      $error("freed line %0d not offered (ready %b line %0d)", lines[3], dat_trk_alloc_ready,
             dat_trk_alloc_line);
      error_count++;
    end
    for (int index = 0; index < NumLines; index++) begin
      if (index != 3) begin
        free_line(lines[index]);
      end
      trk_busy[index] = 1'b0;
    end
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b1) begin
      $error("reservation not ready after every line was freed");
      error_count++;
    end
  endtask

  // Flits that match no line, a wrong opcode and a repeated beat are logged
  task automatic directed_unexpected();
    dat_flit_t             flit;
    dat_flit_t             first;
    dat_flit_t             second;
    unexp_log_t            expected;
    trk_idx_t              trk;
    int                    line;
    beat_data_t            data     [2];
    logic       [BE_W-1:0] full_be  [2];

    flit        = '0;
    flit.src_id = 7'd12;
    flit.txn_id = 8'h3c;
    flit.dbid   = 8'd5;
    flit.opcode = DAT_COPY_BACK_WR_DATA;
    flit.be     = '1;
    expected    = '{is_dat: 1'b1, src_id: 7'd12, txn_id: 8'h3c, opcode: 4'h4};
    unexp_expected.push_back(expected);
    in_pool.push_back(flit);
    repeat (10) @(posedge clk);

    get_trk(trk);
    alloc_line(trk, line);
    flit.opcode = DAT_COMP_DATA;
    flit.dbid   = DBID_W'(trk);
    flit.txn_id = TXN_W'(trk);
    expected    = '{is_dat: 1'b1, src_id: 7'd12, txn_id: TXN_W'(trk), opcode: 4'h1};
    unexp_expected.push_back(expected);
    in_pool.push_back(flit);
    repeat (10) @(posedge clk);

    // Beat 0 twice: the second copy is dropped
    data    = '{random_data(), random_data()};
    full_be = '{'1, '1};
    expect_event(trk, DEV_WRITE_DATA, ST_UD, 1'b0, 1'b0, ERR_OK);
    send_in(DAT_COPY_BACK_WR_DATA, trk, line, data, full_be, ST_UD, 1'b0);
    second = in_pool.pop_back();
    first  = in_pool.pop_back();
    in_pool.push_back(first);
    repeat (10) @(posedge clk);
    expected = '{is_dat: 1'b1, src_id: first.src_id, txn_id: first.txn_id, opcode: 4'h4};
    unexp_expected.push_back(expected);
    in_pool.push_back(first);
    repeat (10) @(posedge clk);
    in_pool.push_back(second);
    wait_event(trk, DEV_WRITE_DATA);
    write_line(line);
    free_line(line);
    trk_busy[trk] = 1'b0;
    repeat (20) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      $error("%0d unexpected-flit logs missing", unexp_expected.size());
      error_count++;
    end
  endtask

  // A slot and the tracker of the same low index each own a line, and snoop
  // data for either lands in its own line. Slot TxnIDs with no line, or past
  // the last slot, are logged.
  task automatic directed_slots();
    agent_t                slot;
    agent_t                trk;
    int                    slot_line;
    int                    trk_line;
    beat_data_t            slot_data [2];
    beat_data_t            trk_data  [2];
    logic       [BE_W-1:0] full_be   [2];
    dat_flit_t             flit;
    unexp_log_t            expected;

    slot_busy[3] = 1'b1;
    trk_busy[3]  = 1'b1;
    slot         = slot_agent(3);
    trk          = agent_t'(3);
    full_be      = '{'1, '1};
    slot_data    = '{random_data(), random_data()};
    trk_data     = '{random_data(), random_data()};
    alloc_line(slot, slot_line);
    alloc_line(trk, trk_line);
    expect_event(slot, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
    expect_event(trk, DEV_SNOOP_DATA, ST_SC, 1'b0, 1'b1, ERR_OK);
    send_in(DAT_SNP_RESP_DATA, slot, slot_line, slot_data, full_be, ST_I, 1'b1);
    send_in(DAT_SNP_RESP_DATA_FWDED, trk, trk_line, trk_data, full_be, ST_SC, 1'b0);
    wait_event(slot, DEV_SNOOP_DATA);
    wait_event(trk, DEV_SNOOP_DATA);
    write_line(slot_line);
    write_line(trk_line);

    for (int index = 0; index < 2; index++) begin
      flit         = '0;
      flit.src_id  = 7'd20;
      flit.opcode  = DAT_SNP_RESP_DATA;
      flit.txn_id  = (index == 0) ? agent_txn(slot_agent(5)) : txn_id_t'(64 + NUM_BINV);
      flit.data_id = 1'b0;
      expected     = '{is_dat: 1'b1, src_id: 7'd20, txn_id: flit.txn_id, opcode: 4'h2};
      unexp_expected.push_back(expected);
      in_pool.push_back(flit);
      repeat (10) @(posedge clk);
    end

    free_line(slot_line);
    free_line(trk_line);
    slot_busy[3] = 1'b0;
    trk_busy[3]  = 1'b0;
    repeat (20) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      $error("%0d slot TxnID logs missing", unexp_expected.size());
      error_count++;
    end
  endtask

  // A streamed burst whose two beats wait in the R skid buffer while DAT out
  // is held. The pulse marks each beat as it is taken from R, and the DBID is
  // the answer given at that point, not the one given while the beat waits.
  task automatic directed_stream_dbid();
    trk_idx_t  trk;
    txn_id_t   txn;
    resp_err_e err;
    int        pulses_before;
    int        last_before;

    out_hold = 1'b1;
    get_trk(trk);
    get_txn(txn);
    rhdr_table[trk].to_buffer = 1'b0;
    rhdr_table[trk].line      = '0;
    rhdr_table[trk].tgt_id    = 7'd12;
    rhdr_table[trk].txn_id    = txn;
    rhdr_table[trk].resp      = ST_UC;
    rdbid_table[trk][0]       = ack_dbid(ack_idx_t'(3));
    rdbid_table[trk][1]       = ack_dbid(ack_idx_t'(3));
    pulses_before             = rbeat_pulses;
    last_before               = rbeat_last_pulses;
    send_memory(trk, 0, 1'b0, err);

    repeat (30) @(posedge clk);
    if (rbeat_pulses - pulses_before != 2 || rbeat_last_pulses - last_before != 1) begin
      $error("held stream: %0d pulses (%0d last), expected 2 (1 last) into the skid buffer",
             rbeat_pulses - pulses_before, rbeat_last_pulses - last_before);
      error_count++;
    end
    if (m_axi_rready !== 1'b0) begin
      $error("held stream: RREADY high with both skid entries full");
      error_count++;
    end

    // A later answer must not reach the beats already held
    rdbid_table[trk][0] = DBID_W'(trk);
    rdbid_table[trk][1] = DBID_W'(trk);
    repeat (3) @(posedge clk);
    out_hold = 1'b0;
    wait_out_done(txn);
    if (rbeat_pulses - pulses_before != 2 || rbeat_last_pulses - last_before != 1) begin
      $error("stream: %0d pulses (%0d last), expected 2 (1 last)", rbeat_pulses - pulses_before,
             rbeat_last_pulses - last_before);
      error_count++;
    end
    rdbid_table[trk][0] = DBID_W'(trk);
    rdbid_table[trk][1] = DBID_W'(trk);
    txn_busy[txn]       = 1'b0;
    trk_busy[trk]       = 1'b0;
  endtask

  // A flit offered in the first cycle after reset waits one cycle and is taken once
  task automatic first_cycle_access();
    dat_flit_t  flit;
    unexp_log_t expected;
    flit        = '0;
    flit.src_id = 7'd33;
    flit.txn_id = 8'h71;
    flit.dbid   = 8'd9;
    flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
    expected    = '{is_dat: 1'b1, src_id: 7'd33, txn_id: 8'h71, opcode: 4'h5};
    unexp_expected.push_back(expected);
    dat_in_valid = 1'b1;
    dat_in_flit  = flit;
    @(posedge clk);
    if (dat_in_ready !== 1'b0) begin
      $error("DAT in ready in the first cycle after reset");
      error_count++;
    end
    repeat (10) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      $error("flit offered at reset end was not logged");
      error_count++;
    end
  endtask

  initial begin
    error_count       = 0;
    cycle             = 0;
    idle_cycles       = 0;
    finished_jobs     = 0;
    event_count       = 0;
    w_beats           = 0;
    unexp_count       = 0;
    stream_beats      = 0;
    rbeat_pulses      = 0;
    rbeat_last_pulses = 0;
    out_hold          = 1'b0;
    out_percent       = 100;
    w_percent         = 100;
    in_percent        = 100;
    r_percent         = 100;
    atomic_count      = 0;
    clear_model();
    // Reset falls after time zero, so that every simulator sees its edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    directed_reservation();
    drain("reservation");
    directed_unexpected();
    drain("unexpected");
    directed_slots();
    drain("slots");
    directed_stream_dbid();
    drain("stream DBID");

    // Each kind alone, then all mixed
    for (int kind = 0; kind < NumJobKinds; kind++) begin
      launch_jobs(20, kind, kind);
      drain($sformatf("kind %0d", kind));
    end
    launch_jobs(RandomJobs, 0, NumJobKinds - 1);
    drain("random");
    if (rbeat_pulses != stream_beats || 2 * rbeat_last_pulses != stream_beats) begin
      $error("%0d R beat pulses (%0d last) for %0d streamed beats", rbeat_pulses,
             rbeat_last_pulses, stream_beats);
      error_count++;
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    fork
      begin : traffic
        launch_jobs(ResetJobs, 0, NumJobKinds - 1);
        @(posedge clk);
      end
      begin
        repeat (300) @(posedge clk);
      end
    join_any
    disable fork;
    do_reset(2);
    clear_model();
    first_cycle_access();
    launch_jobs(ResetJobs, 0, NumJobKinds - 1);
    drain("after reset");

    $display("jobs %0d, events %0d, W beats %0d, unexpected logs %0d, atomics %0d", finished_jobs,
             event_count, w_beats, unexp_count, atomic_count);
    if (atomic_count == 0) begin
      $error("no atomic ran");
      error_count++;
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
