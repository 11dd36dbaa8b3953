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

  // Zero-load distances in cycles, for the line store in register files.
  // Each can be set by a plusarg of the same name in lower case, to run the
  // testbench against the store in flip-flops.
  localparam int SendDistance = 2;
  localparam int WriteDistance = 2;
  localparam int StreamDistance = 1;
  localparam int AmoDoneMin = 4;
  localparam int AmoDoneMax = 4;
  localparam int UnexpDistance = 1;

  // A run not done after AmoDoneLimit cycles is lost. Background traffic
  // keeps the progress watchdog quiet, so every test also ends at MaxCycles.
  localparam int AmoDoneLimit = 1000;
  localparam int MaxCycles = 200000;
  localparam int ErrorPrintLimit = 20;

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

  // Message of an atomic whose last beat is held back
  localparam int HoldNone = 0;
  localparam int HoldWrite = 1;
  localparam int HoldMemory = 2;
  localparam int HoldSnoop = 3;

  // Atomic classes
  localparam int AtomicAny = 0;
  localparam int AtomicArith = 1;
  localparam int AtomicBitwise = 2;
  localparam int AtomicSwap = 3;
  localparam int AtomicCompare = 4;
  localparam int AtomicStore = 5;

  // Agent numbering: trackers from 0, back-invalidation slots from SlotBase
  localparam int SlotBase = 1 << (AGENT_W - 1);

  // What a line is reserved for
  localparam buf_kind_t KindMemory = '{write: 1'b0, snoop: 1'b0};
  localparam buf_kind_t KindWrite = '{write: 1'b1, snoop: 1'b0};
  localparam buf_kind_t KindSnoop = '{write: 1'b0, snoop: 1'b1};
  localparam buf_kind_t KindBoth = '{write: 1'b1, snoop: 1'b1};

  typedef logic [DATA_W-1:0] beat_data_t;

  typedef struct {
    trk_idx_t   id;
    beat_data_t data[2];
    logic [1:0] resp[2];
    int         next;
    int         ready_beats;
  } r_burst_t;

  typedef struct {
    logic [DATBUF_W-1:0] line;
    beat_data_t          data;
    logic [BE_W-1:0]     strb;
    logic                last;
  } w_beat_t;

  typedef struct {
    trk_dat_amo_t amo;
    int           old_line;
    int           operand_line;
    resp_err_e    err;
    txn_id_t      txn;
    dat_evt_e     old_kind;
    int           hold;
    dat_flit_t    held_flit;
    bit           early_operand;
    bit           early_old;
  } atomic_job_t;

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
  buf_kind_t                      trk_dat_alloc_kind;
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
  logic                           dat_trk_amo_ready;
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
      .trk_dat_alloc_kind    (trk_dat_alloc_kind),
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
      .dat_trk_amo_ready     (dat_trk_amo_ready),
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

  string                        test_name;
  int                           error_count;
  int                           cycle;
  int                           idle_cycles;
  int                           active_jobs;
  int                           finished_jobs;
  int                           out_percent;
  int                           w_percent;
  int                           in_percent;
  int                           r_percent;
  int                           pulse_percent;
  int                           amo_delay_percent;
  int                           amo_delay_max;
  int                           early_percent;
  bit                           traffic_fixed;
  bit                           r_in_order;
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

  // Expected distances, localparams unless set by plusargs
  int                           send_distance;
  int                           write_distance;
  int                           stream_distance;
  int                           amo_done_min;
  int                           amo_done_max;

  // Line model: final contents, which do not depend on arrival order
  logic          [         7:0] model_data         [NumLines] [2] [BE_W];
  bit                           model_written      [NumLines] [2] [BE_W];
  bit                           model_full         [NumLines] [2];
  bit                           model_owned        [NumLines];
  int                           model_writes       [NumLines];
  int                           model_sends        [NumLines];
  int                           send_line_of       [int];

  // Tracker side
  bit                           trk_busy           [ NUM_TRK];
  bit                           slot_busy          [NUM_BINV];
  bit                           txn_busy           [     256];
  trk_dat_rhdr_t                rhdr_table         [ NUM_TRK];
  dbid_t                        rdbid_table        [ NUM_TRK] [2];
  agent_t                       alloc_requests     [       $];
  buf_kind_t                    alloc_kind         [       $];
  int                           alloc_result       [int];
  trk_dat_send_t                send_queue         [       $];
  int                           send_done          [int];
  logic          [DATBUF_W-1:0] free_queue         [       $];
  logic          [DATBUF_W-1:0] wq_queue           [       $];
  trk_dat_amo_t                 amo_queue          [       $];
  bit                           amo_busy           [ NUM_TRK];
  int                           wq_done            [int];

  // Registered tracker outputs, and actions taken in the cycle of a done
  logic                         send_valid_q;
  trk_dat_send_t                send_q;
  logic                         free_valid_q;
  logic          [DATBUF_W-1:0] free_line_q;
  logic                         wq_valid_q;
  logic          [DATBUF_W-1:0] wq_line_q;
  bit                           early_send         [ NUM_TRK];
  trk_dat_send_t                early_send_data    [ NUM_TRK];
  bit                           early_wq           [ NUM_TRK];
  logic          [DATBUF_W-1:0] early_wq_line      [ NUM_TRK];
  bit                           early_free         [ NUM_TRK];
  logic          [DATBUF_W-1:0] early_free_line    [ NUM_TRK];
  logic                         early_send_valid;
  logic                         early_wq_valid;
  logic                         early_free_valid;
  int                           amo_delay;
  bit                           amo_delay_set;

  // Channel pools
  dat_flit_t                    in_pool            [       $];
  dat_flit_t                    in_priority        [       $];
  r_burst_t                     r_pool             [       $];

  // Expectations
  dat_trk_evt_t                 event_expected     [int];
  bit                           event_seen         [int];
  dat_flit_t                    out_expected       [int];
  w_beat_t                      w_expected         [       $];
  unexp_log_t                   unexp_expected     [       $];

  // Atomic runs as seen at the ports
  bit                           amo_taken          [ NUM_TRK];
  int                           amo_take_cycle     [ NUM_TRK];
  int                           amo_distance       [ NUM_TRK];
  int                           runs_taken;
  int                           runs_done;
  int                           runs_waited;
  int                           amo_distance_high;
  bit                           amo_shown;
  int                           amo_show_cycle;
  int                           amo_wait;
  bit                           run_active;
  int                           amo_switch_percent;
  int                           runs_switched;
  int                           last_take_cycle;
  int                           runs_back_to_back;
  int                           early_actions;
  int                           in_during_runs;

  // Port rules
  int                           reset_age;
  bit                           rready_cause       [       2];
  bit                           rready_stall       [       2];
  int                           rready_no_stall;
  int                           rready_low;
  int                           rready_faults;
  bit                           out_stalled;
  dat_flit_t                    out_stalled_flit;
  int                           out_stall_cycles;
  int                           out_shown;
  bit                           w_stalled;
  beat_data_t                   w_stalled_data;
  logic          [    BE_W-1:0] w_stalled_strb;
  logic                         w_stalled_last;
  int                           w_stall_cycles;
  int                           stall_faults;

  // Cycle records for the distances
  int                           send_take_cycle    [int];
  int                           out_show_cycle     [int];
  int                           wq_push_cycle      [int];
  int                           w_show_cycle       [int];
  int                           r_take_cycle       [int];
  int                           event_cycle        [int];
  int                           in_take_cycle;
  int                           unexp_distance;
  int                           r_in_meetings;

  // Directed groups and background traffic
  int                           group_ready;
  bit                           group_go;
  int                           group_events;
  int                           group_done;
  atomic_job_t                  group_members      [       4];
  bit                           background_on;
  int                           background_active;

  assign trk_dat_rhdr = rhdr_table[dat_trk_rid];
  assign trk_dat_rdbid = rdbid_table[dat_trk_rid][dat_trk_rlast];

  // Planned actions go out combinationally in the cycle of the done, when
  // the registered output of their kind is idle
  assign early_send_valid = dat_trk_amo_done_valid && early_send[dat_trk_amo_done_trk] &&
      !send_valid_q;
  assign early_wq_valid = dat_trk_amo_done_valid && early_wq[dat_trk_amo_done_trk] && !wq_valid_q;
  assign early_free_valid = dat_trk_amo_done_valid && early_free[dat_trk_amo_done_trk] &&
      !free_valid_q;
  assign trk_dat_send_valid = send_valid_q || early_send_valid;
  assign trk_dat_send = send_valid_q ? send_q : early_send_data[dat_trk_amo_done_trk];
  assign axi_dat_wq_valid = wq_valid_q || early_wq_valid;
  assign axi_dat_wq_line = wq_valid_q ? wq_line_q : early_wq_line[dat_trk_amo_done_trk];
  assign trk_dat_free_valid = free_valid_q || early_free_valid;
  assign trk_dat_free_line = free_valid_q ? free_line_q : early_free_line[dat_trk_amo_done_trk];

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

  task automatic fail(string message);
    error_count++;
    if (error_count <= ErrorPrintLimit) begin
      $error("%s", message);
    end
  endtask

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

  function automatic bit atomic_in_class(trk_dat_amo_t amo, int kind);
    bit arith;
    arith = amo.amo_op inside {AMO_ADD, AMO_SMAX, AMO_SMIN, AMO_UMAX, AMO_UMIN};
    case (kind)
      AtomicArith:   return amo.opcode == REQ_ATOMIC_LOAD && arith;
      AtomicBitwise: return amo.opcode == REQ_ATOMIC_LOAD && !arith;
      AtomicSwap:    return amo.opcode == REQ_ATOMIC_SWAP;
      AtomicCompare: return amo.opcode == REQ_ATOMIC_COMPARE;
      AtomicStore:   return amo.opcode == REQ_ATOMIC_STORE;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic trk_dat_amo_t atomic_of_class(trk_idx_t trk, int kind);
    trk_dat_amo_t amo;
    do begin
      amo = random_atomic(trk);
    end while (!atomic_in_class(
        amo, kind
    ));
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

  task automatic alloc_line(agent_t agent, output int line, input buf_kind_t kind);
    alloc_requests.push_back(agent);
    alloc_kind.push_back(kind);
    while (!alloc_result.exists(int'(agent))) @(posedge clk);
    line = alloc_result[int'(agent)];
    alloc_result.delete(int'(agent));
  endtask

  task automatic wait_cycles(int low, int high);
    repeat ($urandom_range(high, low)) @(posedge clk);
  endtask

  // Step to just after the next edge, where a push is seen by every driver
  // at the edge that follows
  task automatic next_step();
    @(posedge clk);
    #1;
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

  // The two flits of one DAT in message, with the model updated for both
  task automatic make_in(dat_op_e opcode, agent_t agent, int line, beat_data_t data[2],
                         logic [BE_W-1:0] be[2], cstate_e resp, logic pass_dirty,
                         output dat_flit_t flits[2]);
    node_id_t source;
    bit       snoop;
    snoop  = (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_FWDED);
    source = node_id_t'($urandom_range(71));
    if (snoop) begin
      snoop_source[int'(agent)] = source;
    end
    for (int beat = 0; beat < 2; beat++) begin
      flits[beat]            = '0;
      flits[beat].tgt_id     = NodeId;
      flits[beat].src_id     = snoop ? source : node_id_t'($urandom_range(71));
      flits[beat].opcode     = opcode;
      flits[beat].resp       = resp;
      flits[beat].pass_dirty = pass_dirty;
      flits[beat].err        = ERR_OK;
      flits[beat].data_id    = beat[0];
      flits[beat].be         = be[beat];
      flits[beat].data       = data[beat];
      if (snoop) begin
        flits[beat].txn_id = agent_txn(agent);
        flits[beat].dbid   = '0;
        model_fill(line, beat, data[beat]);
      end else begin
        flits[beat].txn_id = txn_id_t'($urandom);
        flits[beat].dbid   = DBID_W'(agent);
        model_write(line, beat, data[beat], be[beat]);
      end
    end
  endtask

  // Two flits of one DAT in message go into the pool, to leave in any order
  task automatic send_in(dat_op_e opcode, agent_t agent, int line, beat_data_t data[2],
                         logic [BE_W-1:0] be[2], cstate_e resp, logic pass_dirty);
    dat_flit_t flits[2];
    make_in(opcode, agent, line, data, be, resp, pass_dirty, flits);
    in_pool.push_back(flits[0]);
    in_pool.push_back(flits[1]);
  endtask

  // A burst of ready_beats 0 or 1 waits, whole or in part, for release_r
  task automatic send_memory(trk_idx_t trk, int line, logic to_buffer, output resp_err_e err,
                             input int ready_beats = 2, input bit clean = 1'b0);
    r_burst_t burst;
    burst.id          = trk;
    burst.next        = 0;
    burst.ready_beats = ready_beats;
    err               = ERR_OK;
    for (int beat = 0; beat < 2; beat++) begin
      burst.data[beat] = random_data();
      burst.resp[beat] = (!clean && $urandom_range(9) == 0) ? 2'($urandom_range(3)) : 2'b00;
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
        flit.pass_dirty                                  = (flit.resp == ST_UD);
        flit.err                                         = axi_err(burst.resp[beat]);
        flit.data_id                                     = beat[0];
        flit.be                                          = '1;
        flit.data                                        = burst.data[beat];
        out_expected[out_key(flit.txn_id, flit.data_id)] = flit;
      end
    end
  endtask

  task automatic release_r(trk_idx_t trk, int beats);
    foreach (r_pool[index]) begin
      if (r_pool[index].id == trk) begin
        r_pool[index].ready_beats = beats;
        return;
      end
    end
    $fatal(1, "no held burst for tracker %0d", trk);
  endtask

  task automatic buffer_read(trk_idx_t trk, int line);
    rhdr_table[trk]           = '0;
    rhdr_table[trk].to_buffer = 1'b1;
    rhdr_table[trk].line      = DATBUF_W'(line);
  endtask

  // A buffer send, with the expected flits taken from the line as it is now
  function automatic trk_dat_send_t make_send(trk_idx_t trk, int line, logic free_line,
                                              txn_id_t txn);
    trk_dat_send_t send;
    dat_flit_t     flit;
    send.line      = DATBUF_W'(line);
    send.tgt_id    = node_id_t'($urandom_range(71));
    send.txn_id    = txn;
    send.dbid      = DBID_W'(trk);
    // UD is granted only by an accepted WriteUniqueFullStash, and it alone
    // passes dirty
    send.resp      = cstate_e'($urandom_range(3));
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
      flit.pass_dirty                     = (send.resp == ST_UD);
      flit.err                            = send.err;
      flit.data_id                        = beat[0];
      flit.be                             = model_strb(line, beat);
      flit.data                           = model_beat(line, beat);
      out_expected[out_key(txn, beat[0])] = flit;
    end
    return send;
  endfunction

  task automatic send_line(trk_idx_t trk, int line, logic free_line, txn_id_t txn);
    send_done[int'(trk)] = 0;
    send_queue.push_back(make_send(trk, line, free_line, txn));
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

  // Beats of the R pool that may be shown
  function automatic int r_released();
    int beats;
    beats = 0;
    foreach (r_pool[index]) begin
      if (r_pool[index].ready_beats > r_pool[index].next) begin
        beats += r_pool[index].ready_beats - r_pool[index].next;
      end
    end
    return beats;
  endfunction

  // DAT in flits of an agent still in the pool
  function automatic bit in_pool_holds(agent_t agent);
    foreach (in_pool[index]) begin
      if (in_pool[index].opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED}) begin
        if (in_pool[index].txn_id == agent_txn(agent)) return 1'b1;
      end else if (in_pool[index].dbid == DBID_W'(agent)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_w_done();
    while (w_expected.size() != 0) @(posedge clk);
  endtask

  // Nothing queued or shown on any channel, then some idle cycles
  task automatic wait_quiet(int cycles);
    while (in_pool.size() != 0 || in_priority.size() != 0 || r_released() != 0 ||
           send_queue.size() != 0 || wq_queue.size() != 0 || free_queue.size() != 0 ||
           amo_queue.size() != 0 || out_expected.size() != 0 || w_expected.size() != 0 ||
           dat_in_valid || m_axi_rvalid || dat_out_valid || m_axi_wvalid) begin
      @(posedge clk);
    end
    repeat (cycles) @(posedge clk);
  endtask

  // ==========================================================================
  // Atomic steps
  // ==========================================================================

  // Both lines reserved. One atomic at a time holds a part of its two lines,
  // to avoid a deadlock of atomics that each hold one line.
  task automatic atomic_prepare(trk_idx_t trk, int kind, output atomic_job_t job,
                                input buf_kind_t old_kind = KindSnoop);
    job.amo           = atomic_of_class(trk, kind);
    job.txn           = '0;
    job.hold          = HoldNone;
    job.held_flit     = '0;
    job.early_operand = 1'b0;
    job.early_old     = 1'b0;
    while (atomic_allocating) @(posedge clk);
    atomic_allocating = 1'b1;
    if ($urandom_range(1) == 0) begin
      alloc_line(trk, job.operand_line, KindWrite);
      alloc_line(trk, job.old_line, old_kind);
    end else begin
      alloc_line(trk, job.old_line, old_kind);
      alloc_line(trk, job.operand_line, KindWrite);
    end
    atomic_allocating    = 1'b0;
    job.amo.old_line     = DATBUF_W'(job.old_line);
    job.amo.operand_line = DATBUF_W'(job.operand_line);
  endtask

  // Operand as write data, old line from the owner's snoop data or from
  // memory. With a hold, one beat of the named message stays back in
  // held_flit or in the R pool.
  task automatic atomic_messages(inout atomic_job_t job, input int hold, input bit clean = 1'b0);
    trk_idx_t              trk;
    beat_data_t            operand    [2];
    beat_data_t            old_data   [2];
    logic       [BE_W-1:0] operand_be [2];
    logic       [BE_W-1:0] full_be    [2];
    dat_flit_t             write_flits[2];
    dat_flit_t             snoop_flits[2];
    logic                  from_snoop;
    int                    held_beat;

    trk     = job.amo.trk;
    full_be = '{'1, '1};
    for (int beat = 0; beat < 2; beat++) begin
      operand[beat]    = random_data();
      old_data[beat]   = random_data();
      operand_be[beat] = (beat[0] == job.amo.data_id) ? operand_mask(job.amo) : '0;
    end
    // Edge values often, so that carries, signs and equal compares occur
    if ($urandom_range(2) == 0) begin
      for (int index = 0; index < BE_W; index++) begin
        operand[job.amo.data_id][index*8+:8]  = 8'($urandom_range(1) ? 8'hff : 8'h00);
        old_data[job.amo.data_id][index*8+:8] = 8'($urandom_range(1) ? 8'h80 : 8'h7f);
      end
    end
    if (job.amo.opcode == REQ_ATOMIC_COMPARE && $urandom_range(1) == 0) begin
      operand[job.amo.data_id] = old_data[job.amo.data_id];
    end

    case (hold)
      HoldMemory: from_snoop = 1'b0;
      HoldSnoop:  from_snoop = 1'b1;
      default:    from_snoop = 1'($urandom_range(1));
    endcase
    job.hold  = hold;
    job.err   = ERR_OK;
    held_beat = $urandom_range(1);
    expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
    make_in(DAT_NON_COPY_BACK_WR_DATA, trk, job.operand_line, operand, operand_be, ST_I, 1'b0,
            write_flits);
    if (hold == HoldWrite) begin
      job.held_flit = write_flits[held_beat];
    end

    if (from_snoop) begin
      job.old_kind = DEV_SNOOP_DATA;
      expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
      make_in(DAT_SNP_RESP_DATA, trk, job.old_line, old_data, full_be, ST_I, 1'b1, snoop_flits);
      if (hold == HoldSnoop) begin
        job.held_flit = snoop_flits[held_beat];
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (!(hold == HoldSnoop && beat == held_beat)) in_pool.push_back(snoop_flits[beat]);
      end
      if (hold == HoldNone) wait_cycles(0, 6);
    end else begin
      job.old_kind = DEV_MEM_DATA;
      buffer_read(trk, job.old_line);
      send_memory(trk, job.old_line, 1'b1, job.err, (hold == HoldMemory) ? 1 : 2, clean);
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, job.err);
    end
    for (int beat = 0; beat < 2; beat++) begin
      if (!(hold == HoldWrite && beat == held_beat)) in_pool.push_back(write_flits[beat]);
    end
  endtask

  // Message whose event comes only after release_held
  function automatic dat_evt_e held_kind(atomic_job_t job);
    return (job.hold == HoldWrite) ? DEV_WRITE_DATA : job.old_kind;
  endfunction

  function automatic dat_evt_e first_kind(atomic_job_t job);
    return (job.hold == HoldWrite) ? job.old_kind : DEV_WRITE_DATA;
  endfunction

  task automatic release_held(atomic_job_t job);
    if (job.hold == HoldMemory) begin
      release_r(job.amo.trk, 2);
    end else begin
      in_priority.push_back(job.held_flit);
    end
  endtask

  // Model of the run, then the request, held by the driver until taken.
  // Planned actions on the two lines go out in the cycle of the done.
  task automatic atomic_run(inout atomic_job_t job);
    trk_idx_t              trk;
    beat_data_t            new_beat;
    beat_data_t            old_beat;
    logic       [BE_W-1:0] mask;
    int                    data_id;

    trk      = job.amo.trk;
    data_id  = int'(job.amo.data_id);
    old_beat = model_beat(job.old_line, data_id);
    atomic_reference(job.amo, old_beat, model_beat(job.operand_line, data_id), new_beat, mask);
    for (int index = 0; index < BE_W; index++) begin
      if (mask[index]) begin
        model_data[job.old_line][data_id][index]     = new_beat[index*8+:8];
        model_data[job.operand_line][data_id][index] = old_beat[index*8+:8];
      end
      model_written[job.operand_line][data_id][index]  = mask[index];
      model_written[job.operand_line][!data_id][index] = 1'b0;
    end
    model_full[job.operand_line] = '{1'b0, 1'b0};

    if (job.early_operand) begin
      if (job.amo.opcode != REQ_ATOMIC_STORE) begin
        get_txn(job.txn);
        send_done[int'(trk)] = 0;
        early_send_data[trk] = make_send(trk, job.operand_line, 1'b1, job.txn);
        early_send[trk]      = 1'b1;
      end else begin
        early_free_line[trk] = DATBUF_W'(job.operand_line);
        early_free[trk]      = 1'b1;
      end
    end
    if (job.early_old && job.err == ERR_OK) begin
      wq_done[job.old_line] = 0;
      early_wq_line[trk]    = DATBUF_W'(job.old_line);
      early_wq[trk]         = 1'b1;
    end

    amo_busy[trk] = 1'b1;
    amo_queue.push_back(job.amo);
    while (amo_busy[trk]) @(posedge clk);
    atomic_count++;
  endtask

  // CompData of the old value from the operand line, or for AtomicStore the
  // operand line given up. The old line is written unless its read failed,
  // then given up.
  task automatic atomic_finish(inout atomic_job_t job);
    trk_idx_t trk;
    trk = job.amo.trk;
    if (job.early_operand) begin
      if (job.amo.opcode != REQ_ATOMIC_STORE) begin
        while (send_done[int'(trk)] == 0) @(posedge clk);
        send_done.delete(int'(trk));
        wait_out_done(job.txn);
        txn_busy[job.txn] = 1'b0;
      end else begin
        while (model_owned[job.operand_line]) @(posedge clk);
      end
    end else if (job.amo.opcode != REQ_ATOMIC_STORE) begin
      get_txn(job.txn);
      send_line(trk, job.operand_line, 1'b1, job.txn);
      model_owned[job.operand_line] = 1'b0;
      wait_out_done(job.txn);
      txn_busy[job.txn] = 1'b0;
    end else begin
      free_line(job.operand_line);
    end

    if (job.err == ERR_OK) begin
      if (job.early_old) begin
        while (wq_done[job.old_line] == 0) @(posedge clk);
        wq_done.delete(job.old_line);
      end else begin
        write_line(job.old_line);
      end
    end
    wait_cycles(0, 3);
    free_line(job.old_line);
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
    alloc_line(agent, line, KindSnoop);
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

  task automatic run_atomic_job(trk_idx_t trk);
    atomic_job_t job;
    atomic_prepare(trk, AtomicAny, job);
    atomic_messages(job, HoldNone);
    wait_event(trk, DEV_WRITE_DATA);
    wait_event(trk, job.old_kind);
    job.early_operand = ($urandom_range(99) < early_percent);
    job.early_old     = ($urandom_range(99) < early_percent);
    atomic_run(job);
    atomic_finish(job);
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
      trk_busy[trk] = 1'b0;
      return;
    end

    if (kind == JobStream) begin
      get_txn(txn);
      rhdr_table[trk].to_buffer = 1'b0;
      rhdr_table[trk].line      = '0;
      rhdr_table[trk].tgt_id    = node_id_t'($urandom_range(71));
      rhdr_table[trk].txn_id    = txn;
      rhdr_table[trk].resp      = cstate_e'($urandom_range(3));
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

    case (kind)
      JobWriteBack, JobWritePartial, JobMergeMemory: alloc_line(trk, line, KindWrite);
      JobMergeSnoop: alloc_line(trk, line, KindBoth);
      JobSnoopSend: alloc_line(trk, line, KindSnoop);
      default: alloc_line(trk, line, KindMemory);
    endcase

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
        buffer_read(trk, line);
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
        buffer_read(trk, line);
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
      trk_dat_alloc_valid <= 1'b0;
      trk_dat_alloc_agent <= '0;
      trk_dat_alloc_kind  <= '0;
    end else begin
      if (trk_dat_alloc_valid && dat_trk_alloc_ready) begin
        void'(alloc_requests.pop_front());
        void'(alloc_kind.pop_front());
        if (model_owned[dat_trk_alloc_line] || model_writes[dat_trk_alloc_line] != 0 ||
            model_sends[dat_trk_alloc_line] != 0) begin
          fail($sformatf("line %0d reserved while in use", dat_trk_alloc_line));
        end
        model_owned[dat_trk_alloc_line] = 1'b1;
        model_clear(int'(dat_trk_alloc_line));
        alloc_result[int'(trk_dat_alloc_agent)] = int'(dat_trk_alloc_line);
      end
      if (alloc_requests.size() != 0 && $urandom_range(3) != 0) begin
        trk_dat_alloc_valid <= 1'b1;
        trk_dat_alloc_agent <= alloc_requests[0];
        trk_dat_alloc_kind  <= alloc_kind[0];
      end else begin
        trk_dat_alloc_valid <= 1'b0;
      end
    end
  end

  // Sends, held until taken. A planned send shown in the cycle of a done and
  // not taken is held from the next cycle like any other.
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_q <= 1'b0;
      send_q       <= '0;
    end else begin
      if (trk_dat_send_valid && dat_trk_send_ready) begin
        if (send_valid_q) void'(send_queue.pop_front());
        send_done[int'(trk_dat_send.dbid)] = 1;
        model_sends[trk_dat_send.line]++;
        send_line_of[int'(trk_dat_send.txn_id)] = int'(trk_dat_send.line);
        if (trk_dat_send.free_line) begin
          model_owned[trk_dat_send.line] = 1'b0;
        end
      end else if (early_send_valid) begin
        send_queue.push_front(trk_dat_send);
      end
      if (dat_trk_amo_done_valid && early_send[dat_trk_amo_done_trk]) begin
        if (!early_send_valid) send_queue.push_back(early_send_data[dat_trk_amo_done_trk]);
        early_send[dat_trk_amo_done_trk] <= 1'b0;
      end
      if (send_queue.size() != 0) begin
        send_valid_q <= 1'b1;
        send_q       <= send_queue[0];
      end else begin
        send_valid_q <= 1'b0;
      end
    end
  end

  // Free and write pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_line_q  <= '0;
      wq_valid_q   <= 1'b0;
      wq_line_q    <= '0;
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
      if (dat_trk_amo_done_valid && early_wq[dat_trk_amo_done_trk]) begin
        if (!early_wq_valid) wq_queue.push_back(early_wq_line[dat_trk_amo_done_trk]);
        early_wq[dat_trk_amo_done_trk] <= 1'b0;
      end
      if (dat_trk_amo_done_valid && early_free[dat_trk_amo_done_trk]) begin
        if (!early_free_valid) free_queue.push_back(early_free_line[dat_trk_amo_done_trk]);
        early_free[dat_trk_amo_done_trk] <= 1'b0;
      end
      free_valid_q <= 1'b0;
      wq_valid_q   <= 1'b0;
      if (free_queue.size() != 0 && $urandom_range(99) < pulse_percent) begin
        free_valid_q <= 1'b1;
        free_line_q  <= free_queue.pop_front();
      end
      if (wq_queue.size() != 0 && $urandom_range(99) < pulse_percent) begin
        wq_valid_q <= 1'b1;
        wq_line_q  <= wq_queue.pop_front();
      end
    end
  end

  // Atomic runs, offered after a random delay and held until taken. While
  // ready is low the run offered may change to another waiting one.
  always @(posedge clk) begin
    if (!rst_n) begin
      trk_dat_amo_valid <= 1'b0;
      trk_dat_amo       <= '0;
      amo_delay     = 0;
      amo_delay_set = 1'b0;
    end else begin
      if (trk_dat_amo_valid && dat_trk_amo_ready === 1'b1) begin
        void'(amo_queue.pop_front());
        amo_delay_set = 1'b0;
      end
      if (trk_dat_amo_valid && dat_trk_amo_ready !== 1'b1) begin
        if (amo_queue.size() > 1 && $urandom_range(99) < amo_switch_percent) begin
          amo_queue.push_back(amo_queue.pop_front());
          trk_dat_amo <= amo_queue[0];
          runs_switched++;
        end
      end else begin
        trk_dat_amo_valid <= 1'b0;
        if (amo_queue.size() != 0) begin
          if (!amo_delay_set) begin
            amo_delay = ($urandom_range(99) < amo_delay_percent) ?
                $urandom_range(amo_delay_max, 1) : 0;
            amo_delay_set = 1'b1;
          end
          if (amo_delay == 0) begin
            trk_dat_amo_valid <= 1'b1;
            trk_dat_amo       <= amo_queue[0];
          end else begin
            amo_delay--;
          end
        end
      end
    end
  end

  // DAT in: directed flits in order first, then any flit of the pool, so
  // beats cross and interleave
  always @(posedge clk) begin
    if (!rst_n) begin
      dat_in_valid <= 1'b0;
      dat_in_flit  <= '0;
    end else if (!(dat_in_valid && !dat_in_ready)) begin
      if (in_priority.size() != 0) begin
        dat_in_valid <= 1'b1;
        dat_in_flit  <= in_priority.pop_front();
      end else if (in_pool.size() != 0 && $urandom_range(99) < in_percent) begin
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

  // AXI R: bursts of different IDs interleave beat by beat, and a beat not
  // yet released is skipped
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
      if (r_current < 0 && $urandom_range(99) < r_percent) begin
        int ready_bursts[$];
        ready_bursts.delete();
        foreach (r_pool[index]) begin
          if (r_pool[index].next < r_pool[index].ready_beats) ready_bursts.push_back(index);
        end
        if (ready_bursts.size() != 0) begin
          r_current = r_in_order ? ready_bursts[0] :
              ready_bursts[$urandom_range(ready_bursts.size()-1)];
        end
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
    if (!traffic_fixed && cycle % 400 == 0) begin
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
    if (!rst_n) begin
      reset_age    = 0;
      rready_cause = '{1'b0, 1'b0};
      rready_stall = '{1'b0, 1'b0};
      out_stalled  = 1'b0;
      w_stalled    = 1'b0;
      amo_shown    = 1'b0;
    end else begin
      cycle++;
      idle_cycles++;

      if (dat_trk_evt_valid) begin
        int key;
        key = event_key(dat_trk_evt.agent, dat_trk_evt.kind);
        idle_cycles = 0;
        event_count++;
        event_cycle[key] = cycle;
        if (!event_expected.exists(key)) begin
          fail($sformatf("unexpected event agent %0d kind %0d", dat_trk_evt.agent, dat_trk_evt.kind
               ));
        end else begin
          if (dat_trk_evt !== event_expected[key]) begin
            fail($sformatf(
                 "event agent %0d kind %0d: got %p, expected %p",
                 dat_trk_evt.agent,
                 dat_trk_evt.kind,
                 dat_trk_evt,
                 event_expected[key]
                 ));
          end
          if (dat_trk_evt.kind == DEV_SNOOP_DATA &&
              dat_snp_evt_src_id !== snoop_source[int'(dat_trk_evt.agent)]) begin
            fail($sformatf(
                 "snoop data of agent %0d: source %0d, expected %0d",
                 dat_trk_evt.agent,
                 dat_snp_evt_src_id,
                 snoop_source[int'(dat_trk_evt.agent)]
                 ));
          end
          event_expected.delete(key);
          event_seen[key] = 1'b1;
        end
      end

      // Sends and writes entered
      if (trk_dat_send_valid && dat_trk_send_ready) begin
        send_take_cycle[int'(trk_dat_send.txn_id)] = cycle;
      end
      if (axi_dat_wq_valid) begin
        wq_push_cycle[int'(axi_dat_wq_line)] = cycle;
      end

      // DAT out: held while stalled, checked when taken
      if (out_stalled) begin
        if (dat_out_valid !== 1'b1) begin
          fail("DAT out valid dropped while stalled");
          stall_faults++;
        end else if (dat_out_flit !== out_stalled_flit) begin
          fail($sformatf(
               "DAT out flit changed while stalled: %p, was %p", dat_out_flit, out_stalled_flit));
          stall_faults++;
        end
      end else if (dat_out_valid === 1'b1) begin
        out_shown++;
        out_show_cycle[out_key(dat_out_flit.txn_id, dat_out_flit.data_id)] = cycle;
      end
      if (dat_out_valid && dat_out_ready) begin
        int key;
        key = out_key(dat_out_flit.txn_id, dat_out_flit.data_id);
        idle_cycles = 0;
        if (!out_expected.exists(key)) begin
          fail($sformatf(
               "unexpected DAT out flit txn %0h data_id %0d",
               dat_out_flit.txn_id,
               dat_out_flit.data_id
               ));
        end else begin
          if (flit_differs(dat_out_flit, out_expected[key])) begin
            fail($sformatf(
                 "DAT out txn %0h data_id %0d: got %p, expected %p",
                 dat_out_flit.txn_id,
                 dat_out_flit.data_id,
                 dat_out_flit,
                 out_expected[key]
                 ));
          end
          out_expected.delete(key);
          if (send_line_of.exists(
                  int'(dat_out_flit.txn_id)
              ) && !out_expected.exists(
                  out_key(dat_out_flit.txn_id, 1'b0)
              ) && !out_expected.exists(
                  out_key(dat_out_flit.txn_id, 1'b1)
              )) begin
            model_sends[send_line_of[int'(dat_out_flit.txn_id)]]--;
            send_line_of.delete(int'(dat_out_flit.txn_id));
          end
        end
      end
      out_stalled      = (dat_out_valid === 1'b1) && (dat_out_ready !== 1'b1);
      out_stalled_flit = dat_out_flit;
      if (out_stalled) out_stall_cycles++;

      // AXI W: held while stalled, checked when taken
      if (w_stalled) begin
        if (m_axi_wvalid !== 1'b1) begin
          fail("WVALID dropped while stalled");
          stall_faults++;
        end else if (m_axi_wdata !== w_stalled_data || m_axi_wstrb !== w_stalled_strb ||
                     m_axi_wlast !== w_stalled_last) begin
          fail("W beat changed while stalled");
          stall_faults++;
        end
      end else if (m_axi_wvalid === 1'b1 && w_expected.size() != 0 && !w_expected[0].last) begin
        w_show_cycle[int'(w_expected[0].line)] = cycle;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        idle_cycles = 0;
        w_beats++;
        if (w_expected.size() == 0) begin
          fail("unexpected W beat");
        end else begin
          w_beat_t expected;
          expected = w_expected.pop_front();
          if (m_axi_wstrb !== expected.strb || m_axi_wlast !== expected.last) begin
            fail($sformatf(
                 "W line %0d: strb %h last %b, expected %h %b",
                 expected.line,
                 m_axi_wstrb,
                 m_axi_wlast,
                 expected.strb,
                 expected.last
                 ));
          end
          for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
            if (expected.strb[byte_index] &&
                m_axi_wdata[byte_index*8+:8] !== expected.data[byte_index*8+:8]) begin
              fail($sformatf(
                   "W line %0d byte %0d: %h, expected %h",
                   expected.line,
                   byte_index,
                   m_axi_wdata[byte_index*8+:8],
                   expected.data[byte_index*8+:8]
                   ));
            end
          end
          if (expected.last) begin
            model_writes[expected.line]--;
          end
        end
      end
      w_stalled      = (m_axi_wvalid === 1'b1) && (m_axi_wready !== 1'b1);
      w_stalled_data = m_axi_wdata;
      w_stalled_strb = m_axi_wstrb;
      w_stalled_last = m_axi_wlast;
      if (w_stalled) w_stall_cycles++;

      // Atomic runs: done matched to its run by tracker, before any take of
      // this cycle, so that a done in the cycle of its own take is refused
      if (dat_trk_amo_done_valid) begin
        trk_idx_t trk;
        trk         = dat_trk_amo_done_trk;
        idle_cycles = 0;
        if (!amo_taken[trk]) begin
          fail($sformatf("atomic done for tracker %0d with no run taken", trk));
        end else begin
          amo_taken[trk]    = 1'b0;
          amo_distance[trk] = cycle - amo_take_cycle[trk];
          if (amo_distance[trk] > amo_distance_high) amo_distance_high = amo_distance[trk];
          runs_done++;
        end
        amo_busy[trk] = 1'b0;
      end
      // Ready low from the cycle after a take until the cycle of its done,
      // high in every other cycle
      run_active = 1'b0;
      foreach (amo_taken[trk]) run_active |= amo_taken[trk];
      if (reset_age > 0) begin
        if ($isunknown(dat_trk_amo_ready)) begin
          fail("atomic ready unknown");
        end else if (run_active && dat_trk_amo_ready) begin
          fail($sformatf("atomic ready high in cycle %0d while a run is in progress", cycle));
        end else if (!run_active && !dat_trk_amo_ready) begin
          fail($sformatf("atomic ready low in cycle %0d with no run in progress", cycle));
        end
      end
      if (trk_dat_amo_valid && !amo_shown) begin
        amo_show_cycle = cycle;
        if (cycle == last_take_cycle + 1) runs_back_to_back++;
      end
      if (trk_dat_amo_valid && dat_trk_amo_ready === 1'b1) begin
        trk_idx_t trk;
        trk = trk_dat_amo.trk;
        if (amo_taken[trk]) begin
          fail($sformatf("second run of tracker %0d taken before the done of the first", trk));
        end
        amo_taken[trk]      = 1'b1;
        amo_take_cycle[trk] = cycle;
        amo_wait            = cycle - amo_show_cycle;
        last_take_cycle     = cycle;
        runs_taken++;
        if (amo_wait != 0) runs_waited++;
      end
      amo_shown = trk_dat_amo_valid && (dat_trk_amo_ready !== 1'b1);
      if (early_send_valid) early_actions++;
      if (early_wq_valid) early_actions++;
      if (early_free_valid) early_actions++;
      foreach (amo_taken[trk]) begin
        if (amo_taken[trk] && cycle - amo_take_cycle[trk] == AmoDoneLimit) begin
          $fatal(1, "run of tracker %0d not done after %0d cycles", trk, AmoDoneLimit);
        end
      end

      if (dat_csr_unexp_valid) begin
        idle_cycles    = 0;
        unexp_distance = cycle - in_take_cycle;
        unexp_count++;
        if (unexp_expected.size() == 0) begin
          fail($sformatf(
               "unexpected unexp log src %0d txn %0h", dat_csr_unexp.src_id, dat_csr_unexp.txn_id));
        end else begin
          unexp_log_t expected;
          expected = unexp_expected.pop_front();
          if (dat_csr_unexp !== expected) begin
            fail($sformatf("unexp log %p, expected %p", dat_csr_unexp, expected));
          end
        end
      end
      if (dat_in_valid && dat_in_ready === 1'b1) begin
        in_take_cycle = cycle;
        if (runs_taken != runs_done) in_during_runs++;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        idle_cycles = 0;
        r_take_cycle[int'(m_axi_rid)*2+int'(m_axi_rlast)] = cycle;
      end
      if (m_axi_rvalid && trk_dat_rhdr.to_buffer && dat_in_valid && dat_in_ready === 1'b1) begin
        r_in_meetings++;
      end
      if (dat_trk_rbeat_valid !== (m_axi_rvalid && m_axi_rready && !trk_dat_rhdr.to_buffer)) begin
        fail($sformatf(
             "R beat pulse %b, beat taken %b to buffer %b",
             dat_trk_rbeat_valid,
             m_axi_rvalid && m_axi_rready,
             trk_dat_rhdr.to_buffer
             ));
      end
      if (dat_trk_rbeat_valid) begin
        rbeat_pulses++;
        if (dat_trk_rlast) rbeat_last_pulses++;
        if (dat_trk_rlast !== m_axi_rlast || dat_trk_rid !== trk_idx_t'(m_axi_rid)) begin
          fail($sformatf(
               "R beat pulse names tracker %0d last %b, port has %0d last %b",
               dat_trk_rid,
               dat_trk_rlast,
               m_axi_rid,
               m_axi_rlast
               ));
        end
      end

      // DAT in never waits, not even for the write port
      if (reset_age > 0 && dat_in_ready !== 1'b1) begin
        fail($sformatf("DAT in ready low in cycle %0d", cycle));
      end

      // RREADY may be low in the first cycle after reset, and after that only
      // within two cycles of a DAT out valid or a DAT in beat taken. Drops
      // with DAT out valid but never stalled are counted apart.
      if (reset_age > 0 && m_axi_rready !== 1'b1) begin
        rready_low++;
        if (!rready_cause[0] && !rready_cause[1]) begin
          rready_faults++;
          fail($sformatf(
               "RREADY low in cycle %0d, no DAT out valid or DAT in beat in the two before", cycle
               ));
        end else if (!rready_stall[0] && !rready_stall[1]) begin
          rready_no_stall++;
        end
      end
      rready_cause[1] = rready_cause[0];
      rready_cause[0] = (dat_out_valid === 1'b1) || (dat_in_valid && dat_in_ready === 1'b1);
      rready_stall[1] = rready_stall[0];
      rready_stall[0] = (dat_out_valid === 1'b1 && dat_out_ready !== 1'b1) ||
          (dat_in_valid && dat_in_ready === 1'b1);
      reset_age++;

      if (active_jobs == 0) begin
        idle_cycles = 0;
      end
      if (cycle > MaxCycles) begin
        $fatal(1, "test not finished after %0d cycles", MaxCycles);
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
        fail("valid or ready output high in reset");
      end
    end
  end

  // ==========================================================================
  // Common sequences
  // ==========================================================================

  task automatic clear_model();
    in_pool.delete();
    in_priority.delete();
    r_pool.delete();
    alloc_requests.delete();
    alloc_kind.delete();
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
    send_line_of.delete();
    for (int line = 0; line < NumLines; line++) begin
      model_owned[line]  = 1'b0;
      model_writes[line] = 0;
      model_sends[line]  = 0;
    end
    // Runs cut off by a reset are neither lost nor done
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (amo_taken[trk]) runs_taken--;
      trk_busy[trk]   = 1'b0;
      amo_busy[trk]   = 1'b0;
      amo_taken[trk]  = 1'b0;
      early_send[trk] = 1'b0;
      early_wq[trk]   = 1'b0;
      early_free[trk] = 1'b0;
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
    bit runs_left;
    limit = 0;
    while ((active_jobs != 0 || out_expected.size() != 0 || w_expected.size() != 0) &&
           limit < 20000) begin
      @(posedge clk);
      limit++;
    end
    repeat (20) @(posedge clk);
    runs_left = amo_queue.size() != 0;
    foreach (amo_taken[trk]) runs_left |= amo_taken[trk];
    if (active_jobs != 0 || out_expected.size() != 0 || w_expected.size() != 0 ||
        event_expected.size() != 0 || in_pool.size() != 0 || in_priority.size() != 0 ||
        r_pool.size() != 0 || runs_left) begin
      fail($sformatf(
           "%s: not drained: %0d jobs, %0d DAT out, %0d W, %0d events left%s",
           phase,
           active_jobs,
           out_expected.size(),
           w_expected.size(),
           event_expected.size(),
           runs_left ? ", atomic runs not done" : ""
           ));
    end
  endtask

  task automatic do_reset(int cycles);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Every channel open and every pulse at once, so that timing is set by
  // the sequence alone
  task automatic set_directed_traffic();
    traffic_fixed      = 1'b1;
    r_in_order         = 1'b1;
    in_percent         = 100;
    r_percent          = 100;
    out_percent        = 100;
    w_percent          = 100;
    pulse_percent      = 100;
    amo_delay_percent  = 0;
    amo_switch_percent = 0;
    early_percent      = 0;
  endtask

  task automatic check_distance(string what, int seen, int expected);
    $display("distance %s: %0d", what, seen);
    if (seen != expected) begin
      fail($sformatf("%s: %0d cycles, expected %0d", what, seen, expected));
    end
  endtask

  function automatic int first_show(txn_id_t txn);
    int first;
    first = out_show_cycle[out_key(txn, 1'b0)];
    if (out_show_cycle[out_key(txn, 1'b1)] < first) first = out_show_cycle[out_key(txn, 1'b1)];
    return first;
  endfunction

  // Writebacks on their own lines keep DAT in busy until stopped
  task automatic background_writer();
    background_active++;
    active_jobs++;
    while (background_on) begin
      run_job(JobWriteBack);
    end
    active_jobs--;
    background_active--;
  endtask

  task automatic start_background(int workers);
    background_on = 1'b1;
    for (int worker = 0; worker < workers; worker++) begin
      fork
        background_writer();
      join_none
    end
  endtask

  task automatic stop_background();
    background_on = 1'b0;
    while (background_active != 0) @(posedge clk);
  endtask

  // ==========================================================================
  // Directed sequences of the random test
  // ==========================================================================

  // Every line reserved, one given back, then all given back
  task automatic directed_reservation();
    int lines[NumLines];
    for (int index = 0; index < NumLines; index++) begin
      trk_busy[index] = 1'b1;
      alloc_line(trk_idx_t'(index), lines[index], KindMemory);
    end
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b0) begin
      fail("reservation ready with every line owned");
    end
    free_line(lines[3]);
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b1 || dat_trk_alloc_line !== DATBUF_W'(lines[3])) begin
      fail($sformatf(
           "freed line %0d not offered (ready %b line %0d)",
           lines[3],
           dat_trk_alloc_ready,
           dat_trk_alloc_line
           ));
    end
    for (int index = 0; index < NumLines; index++) begin
      if (index != 3) begin
        free_line(lines[index]);
      end
      trk_busy[index] = 1'b0;
    end
    repeat (2) @(posedge clk);
    if (dat_trk_alloc_ready !== 1'b1) begin
      fail("reservation not ready after every line was freed");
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
    alloc_line(trk, line, KindWrite);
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
      fail($sformatf("%0d unexpected-flit logs missing", unexp_expected.size()));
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
    alloc_line(slot, slot_line, KindSnoop);
    alloc_line(trk, trk_line, KindSnoop);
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
      fail($sformatf("%0d slot TxnID logs missing", unexp_expected.size()));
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
      fail($sformatf(
           "held stream: %0d pulses (%0d last), expected 2 (1 last) into the skid buffer",
           rbeat_pulses - pulses_before,
           rbeat_last_pulses - last_before
           ));
    end
    if (m_axi_rready !== 1'b0) begin
      fail("held stream: RREADY high with both skid entries full");
    end

    // A later answer must not reach the beats already held
    rdbid_table[trk][0] = DBID_W'(trk);
    rdbid_table[trk][1] = DBID_W'(trk);
    repeat (3) @(posedge clk);
    out_hold = 1'b0;
    wait_out_done(txn);
    if (rbeat_pulses - pulses_before != 2 || rbeat_last_pulses - last_before != 1) begin
      fail($sformatf(
           "stream: %0d pulses (%0d last), expected 2 (1 last)",
           rbeat_pulses - pulses_before,
           rbeat_last_pulses - last_before
           ));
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
      fail("DAT in ready in the first cycle after reset");
    end
    repeat (10) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      fail("flit offered at reset end was not logged");
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Directed sequences, each job kind alone, a random mix, and a reset in
  // mid-traffic
  task automatic test_buffer();
    directed_reservation();
    drain("reservation");
    directed_unexpected();
    drain("unexpected");
    directed_slots();
    drain("slots");
    directed_stream_dbid();
    drain("stream DBID");

    for (int kind = 0; kind < NumJobKinds; kind++) begin
      launch_jobs(20, kind, kind);
      drain($sformatf("kind %0d", kind));
    end
    launch_jobs(RandomJobs, 0, NumJobKinds - 1);
    drain("random");
    if (rbeat_pulses != stream_beats || 2 * rbeat_last_pulses != stream_beats) begin
      fail($sformatf(
           "%0d R beat pulses (%0d last) for %0d streamed beats",
           rbeat_pulses,
           rbeat_last_pulses,
           stream_beats
           ));
    end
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
  endtask

  // Atomics whose last message beats reach the ports at the given offsets,
  // with runs requested as soon as both messages are in (or all at once)
  task automatic atomic_group(int count, int holds[4], int offsets[4], bit together, bit early);
    int last_offset;
    group_ready  = 0;
    group_go     = 1'b0;
    group_events = 0;
    group_done   = 0;
    last_offset  = 0;
    for (int index = 0; index < count; index++) begin
      if (offsets[index] > last_offset) last_offset = offsets[index];
    end

    for (int index = 0; index < count; index++) begin
      fork
        automatic int member = index;
        begin
          atomic_job_t job;
          trk_idx_t    trk;
          active_jobs++;
          get_trk(trk);
          atomic_prepare(trk, AtomicAny, job);
          atomic_messages(job, holds[member]);
          wait_event(trk, first_kind(job));
          group_members[member] = job;
          group_ready++;
          while (!group_go) @(posedge clk);
          wait_event(trk, held_kind(job));
          if (together) begin
            group_events++;
            while (group_events != count) @(posedge clk);
          end
          job.early_operand = early;
          job.early_old     = early;
          atomic_run(job);
          atomic_finish(job);
          trk_busy[trk] = 1'b0;
          active_jobs--;
          group_done++;
        end
      join_none
    end

    // Every other beat of the members in, and the R channel idle
    while (group_ready != count) @(posedge clk);
    forever begin
      bit pending;
      pending = in_priority.size() != 0 || m_axi_rvalid || r_released() != 0;
      for (int index = 0; index < count; index++) begin
        pending |= in_pool_holds(group_members[index].amo.trk);
      end
      if (!pending) break;
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
    #1;
    group_go = 1'b1;
    for (int step = 0; step <= last_offset; step++) begin
      for (int index = 0; index < count; index++) begin
        if (offsets[index] == step) release_held(group_members[index]);
      end
      next_step();
    end
    while (group_done != count) @(posedge clk);
  endtask

  task automatic test_amo_pairs();
    // Held message of each atomic and the cycle in which its last beat is let
    // go. Two atomics meet on DAT in and R in one cycle, or follow in
    // consecutive cycles. Four atomics come as two pairs, four in a row, or
    // with last beats that land while the first runs write their results.
    // Cases 5 and 11 request every run at once.
    int holds[12][4] = '{
        '{HoldWrite, HoldMemory, 0, 0},
        '{HoldMemory, HoldSnoop, 0, 0},
        '{HoldWrite, HoldSnoop, 0, 0},
        '{HoldMemory, HoldWrite, 0, 0},
        '{HoldMemory, HoldMemory, 0, 0},
        '{HoldWrite, HoldMemory, 0, 0},
        '{HoldWrite, HoldMemory, HoldSnoop, HoldMemory},
        '{HoldWrite, HoldSnoop, HoldWrite, HoldSnoop},
        '{HoldMemory, HoldWrite, HoldMemory, HoldWrite},
        '{HoldWrite, HoldWrite, HoldSnoop, HoldWrite},
        '{HoldMemory, HoldWrite, HoldSnoop, HoldWrite},
        '{HoldWrite, HoldMemory, HoldSnoop, HoldMemory}
    };
    int offsets[12][4] = '{
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 1, 0, 0},
        '{0, 1, 0, 0},
        '{0, 1, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 1, 1},
        '{0, 1, 2, 3},
        '{0, 1, 2, 3},
        '{0, 2, 3, 4},
        '{0, 3, 4, 5},
        '{0, 0, 1, 1}
    };
    int taken_before;
    int count;
    bit together;

    set_directed_traffic();
    for (int round = 0; round < 6; round++) begin
      for (int item = 0; item < 12; item++) begin
        taken_before       = runs_taken;
        count              = (item < 6) ? 2 : 4;
        together           = (item == 5 || item == 11);
        // Four atomics hold every line. Two leave four lines to writebacks,
        // which take the write port during the runs.
        amo_switch_percent = round[1] ? 50 : 0;
        if (count == 2) start_background(3);
        atomic_group(count, holds[item], offsets[item], together, round[0]);
        if (count == 2) stop_background();
        drain($sformatf("atomic pairs round %0d case %0d", round, item));
        if (runs_taken - taken_before != count) begin
          fail($sformatf(
               "case %0d: %0d runs taken for %0d atomics", item, runs_taken - taken_before, count));
        end
      end
    end
    if (runs_back_to_back == 0) begin
      fail("no atomic run requested in the cycle after a take");
    end
    if (early_actions == 0) begin
      fail("no send, write or free in the cycle of a done");
    end
    if (in_during_runs == 0 || r_in_meetings == 0) begin
      fail($sformatf(
           "%0d DAT in beats during runs, %0d R beats met DAT in", in_during_runs, r_in_meetings));
    end
    $display("atomic pairs: %0d DAT in beats in runs, %0d R beats met DAT in, longest run %0d",
             in_during_runs, r_in_meetings, amo_distance_high);
  endtask

  // R beats for reserved lines meet DAT in beats of writebacks with DAT out
  // idle, at offsets around the cycle of the first DAT in beat
  task automatic meet_case(int offset, int writebacks, int reads);
    trk_idx_t              read_trk        [2];
    int                    read_line       [2];
    resp_err_e             read_err        [2];
    trk_idx_t              write_trk       [3];
    int                    write_line_of   [3];
    dat_flit_t             write_flits     [3] [2];
    dat_flit_t             flits           [2];
    beat_data_t            data            [2];
    logic       [BE_W-1:0] full_be         [2];
    cstate_e               resp;
    txn_id_t               txn;
    int                    in_step;
    int                    r_step;
    int                    meetings_before;
    int                    shown_before;
    int                    low_before;

    full_be = '{'1, '1};
    for (int index = 0; index < reads; index++) begin
      get_trk(read_trk[index]);
      alloc_line(read_trk[index], read_line[index], KindMemory);
      buffer_read(read_trk[index], read_line[index]);
      send_memory(read_trk[index], read_line[index], 1'b1, read_err[index], 0);
      expect_event(read_trk[index], DEV_MEM_DATA, ST_I, 1'b0, 1'b0, read_err[index]);
    end
    for (int index = 0; index < writebacks; index++) begin
      get_trk(write_trk[index]);
      alloc_line(write_trk[index], write_line_of[index], KindWrite);
      data = '{random_data(), random_data()};
      resp = ($urandom_range(1) == 0) ? ST_UD : ST_I;
      expect_event(write_trk[index], DEV_WRITE_DATA, resp, 1'b0, 1'b0, ERR_OK);
      make_in(DAT_COPY_BACK_WR_DATA, write_trk[index], write_line_of[index], data, full_be, resp,
              1'b0, flits);
      write_flits[index] = flits;
    end
    wait_quiet(3);
    #1;

    meetings_before = r_in_meetings;
    shown_before    = out_shown;
    low_before      = rready_low;
    in_step         = (offset < 0) ? -offset : 0;
    r_step          = (offset > 0) ? offset : 0;
    for (int step = 0; step <= ((in_step > r_step) ? in_step : r_step); step++) begin
      if (step == in_step) begin
        for (int index = 0; index < writebacks; index++) begin
          in_priority.push_back(write_flits[index][0]);
          in_priority.push_back(write_flits[index][1]);
        end
      end
      if (step == r_step) begin
        for (int index = 0; index < reads; index++) release_r(read_trk[index], 2);
      end
      next_step();
    end
    for (int index = 0; index < reads; index++) wait_event(read_trk[index], DEV_MEM_DATA);
    for (int index = 0; index < writebacks; index++) wait_event(write_trk[index], DEV_WRITE_DATA);

    if (out_shown != shown_before) begin
      fail($sformatf("offset %0d: DAT out not idle while R met DAT in", offset));
    end
    // The R beats are shown from r_step for at least 2 * reads cycles, the
    // DAT in beats from in_step for exactly 2 * writebacks
    if (r_step < in_step + 2 * writebacks && in_step < r_step + 2 * reads &&
        r_in_meetings == meetings_before) begin
      fail($sformatf("offset %0d: no R beat met a DAT in beat", offset));
    end
    $display("meet offset %0d, %0d writebacks, %0d reads: %0d meetings, RREADY low %0d cycles",
             offset, writebacks, reads, r_in_meetings - meetings_before, rready_low - low_before);

    // Every byte of both kinds of line checked on W, and the read lines on DAT out
    for (int index = 0; index < reads; index++) begin
      get_txn(txn);
      send_line(read_trk[index], read_line[index], 1'b0, txn);
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      write_line(read_line[index]);
      free_line(read_line[index]);
      trk_busy[read_trk[index]] = 1'b0;
    end
    for (int index = 0; index < writebacks; index++) begin
      write_line(write_line_of[index]);
      free_line(write_line_of[index]);
      trk_busy[write_trk[index]] = 1'b0;
    end
    drain($sformatf("meet offset %0d", offset));
  endtask

  task automatic test_r_meets_in();
    int meetings_start;
    int low_start;
    set_directed_traffic();
    meetings_start = r_in_meetings;
    low_start      = rready_low;
    for (int round = 0; round < 3; round++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        meet_case(offset, 1, 1);
      end
      for (int offset = -1; offset <= 5; offset++) begin
        meet_case(offset, 3, 2);
      end
    end
    $display(
        "R meets DAT in: %0d meetings, RREADY low %0d cycles, none outside the rule: %0d faults",
        r_in_meetings - meetings_start, rready_low - low_start, rready_faults);
  endtask

  // Zero-load distances at the ports
  task automatic test_distances();
    trk_idx_t               trk;
    txn_id_t                txn;
    int                     line;
    resp_err_e              err;
    beat_data_t             data     [2];
    logic        [BE_W-1:0] full_be  [2];
    atomic_job_t            job;
    dat_flit_t              flit;
    unexp_log_t             expected;

    set_directed_traffic();
    full_be = '{'1, '1};
    for (int round = 0; round < 4; round++) begin
      // Send and write of a line filled by snoop data
      get_trk(trk);
      alloc_line(trk, line, KindSnoop);
      data = '{random_data(), random_data()};
      expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
      send_in(DAT_SNP_RESP_DATA, trk, line, data, full_be, ST_I, 1'b1);
      wait_event(trk, DEV_SNOOP_DATA);
      $display("distance %s: %0d", "DAT in beat to event (not checked)", event_cycle[event_key(
               trk, DEV_SNOOP_DATA)] - in_take_cycle);
      wait_quiet(4);
      get_txn(txn);
      send_line(trk, line, 1'b0, txn);
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      check_distance("buffer send to DAT out", first_show(txn) - send_take_cycle[int'(txn)],
                     send_distance);
      wait_quiet(4);
      write_line(line);
      wait_w_done();
      check_distance("memory write to WVALID", w_show_cycle[line] - wq_push_cycle[line],
                     write_distance);
      free_line(line);
      trk_busy[trk] = 1'b0;

      // Memory data into a buffer line
      wait_quiet(4);
      get_trk(trk);
      alloc_line(trk, line, KindMemory);
      buffer_read(trk, line);
      send_memory(trk, line, 1'b1, err, 2, 1'b1);
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
      wait_event(trk, DEV_MEM_DATA);
      $display("distance %s: %0d", "R last beat to event (not checked)", event_cycle[event_key(
               trk, DEV_MEM_DATA)] - r_take_cycle[int'(trk)*2+1]);
      wait_quiet(4);
      get_txn(txn);
      send_line(trk, line, 1'b1, txn);
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      check_distance("buffer send to DAT out", first_show(txn) - send_take_cycle[int'(txn)],
                     send_distance);
      trk_busy[trk] = 1'b0;

      // Streamed read
      wait_quiet(4);
      get_trk(trk);
      get_txn(txn);
      rhdr_table[trk]        = '0;
      rhdr_table[trk].tgt_id = node_id_t'($urandom_range(71));
      rhdr_table[trk].txn_id = txn;
      rhdr_table[trk].resp   = ST_UC;
      send_memory(trk, 0, 1'b0, err, 2, 1'b1);
      wait_out_done(txn);
      for (int beat = 0; beat < 2; beat++) begin
        check_distance($sformatf("R beat %0d to DAT out", beat), out_show_cycle[out_key(txn, beat[0]
                       )] - r_take_cycle[int'(trk)*2+beat], stream_distance);
      end
      txn_busy[txn] = 1'b0;
      trk_busy[trk] = 1'b0;
    end

    // Atomics of every class, run at once when requested, then the CompData
    // and the write of the old line
    for (int round = 0; round < 10; round++) begin
      int kind;
      kind = 1 + round % 5;
      wait_quiet(4);
      get_trk(trk);
      atomic_prepare(trk, kind, job);
      atomic_messages(job, HoldNone, 1'b1);
      wait_event(trk, DEV_WRITE_DATA);
      wait_event(trk, job.old_kind);
      wait_quiet(4);
      // Only AtomicStore writes the old line in the cycle of its done. Its
      // operand line is freed, not read, so the W read has the port alone.
      job.early_old     = (kind == AtomicStore);
      job.early_operand = (kind == AtomicStore);
      atomic_run(job);
      if (amo_wait != 0) begin
        fail($sformatf("atomic run waited %0d cycles at zero load", amo_wait));
      end
      $display("distance %s: %0d", $sformatf("atomic run to done (%s)", job.amo.opcode.name()),
               amo_distance[trk]);
      if (amo_distance[trk] < amo_done_min || amo_distance[trk] > amo_done_max) begin
        fail($sformatf(
             "atomic %s run to done: %0d cycles, expected %0d to %0d",
             job.amo.opcode.name(),
             amo_distance[trk],
             amo_done_min,
             amo_done_max
             ));
      end
      atomic_finish(job);
      if (kind != AtomicStore) begin
        check_distance("atomic CompData send to DAT out", first_show(job.txn
                       ) - send_take_cycle[int'(job.txn)], send_distance);
      end else begin
        check_distance("atomic done to memory write",
                       wq_push_cycle[job.old_line] - amo_take_cycle[trk] - amo_distance[trk], 0);
      end
      wait_w_done();
      check_distance("atomic memory write to WVALID",
                     w_show_cycle[job.old_line] - wq_push_cycle[job.old_line], write_distance);
      trk_busy[trk] = 1'b0;
    end

    // A flit that matches no line is logged one cycle after it is taken
    wait_quiet(4);
    flit        = '0;
    flit.src_id = 7'd45;
    flit.txn_id = 8'h5a;
    flit.dbid   = 8'd11;
    flit.opcode = DAT_COPY_BACK_WR_DATA;
    expected    = '{is_dat: 1'b1, src_id: 7'd45, txn_id: 8'h5a, opcode: 4'h4};
    unexp_expected.push_back(expected);
    in_priority.push_back(flit);
    repeat (10) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      fail("flit with no line was not logged");
    end else begin
      check_distance("DAT in beat to unexpected log", unexp_distance, UnexpDistance);
    end
  endtask

  // Byte-checked flows while writebacks on other lines keep DAT in busy
  task automatic contended_writeback();
    trk_idx_t              trk;
    int                    line;
    beat_data_t            data   [2];
    logic       [BE_W-1:0] full_be[2];
    cstate_e               resp;
    dat_flit_t             flits  [2];

    get_trk(trk);
    alloc_line(trk, line, KindWrite);
    full_be = '{'1, '1};
    data    = '{random_data(), random_data()};
    resp    = ($urandom_range(1) == 0) ? ST_UD : ST_I;
    expect_event(trk, DEV_WRITE_DATA, resp, 1'b0, 1'b0, ERR_OK);
    make_in(DAT_COPY_BACK_WR_DATA, trk, line, data, full_be, resp, 1'b0, flits);
    if ($urandom_range(1) == 0) begin
      in_priority.push_back(flits[0]);
      in_priority.push_back(flits[1]);
    end else begin
      in_priority.push_back(flits[1]);
      in_priority.push_back(flits[0]);
    end
    wait_event(trk, DEV_WRITE_DATA);
    write_line(line);
    wait_cycles(0, 2);
    free_line(line);
    trk_busy[trk] = 1'b0;
  endtask

  // Partial write data and dirty snoop data in one line: write first, snoop
  // first, or beats interleaved
  task automatic contended_merge_snoop(int order);
    trk_idx_t              trk;
    int                    line;
    beat_data_t            data       [2];
    beat_data_t            other      [2];
    logic       [BE_W-1:0] be         [2];
    logic       [BE_W-1:0] full_be    [2];
    dat_flit_t             write_flits[2];
    dat_flit_t             snoop_flits[2];

    get_trk(trk);
    alloc_line(trk, line, KindBoth);
    full_be = '{'1, '1};
    for (int beat = 0; beat < 2; beat++) begin
      data[beat]  = random_data();
      other[beat] = random_data();
      be[beat]    = random_be();
    end
    expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
    expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
    make_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0, write_flits);
    make_in(DAT_SNP_RESP_DATA, trk, line, other, full_be, ST_I, 1'b1, snoop_flits);
    case (order)
      0: begin
        in_priority.push_back(write_flits[0]);
        in_priority.push_back(write_flits[1]);
        wait_cycles(0, 3);
        in_priority.push_back(snoop_flits[0]);
        in_priority.push_back(snoop_flits[1]);
      end
      1: begin
        in_priority.push_back(snoop_flits[1]);
        in_priority.push_back(snoop_flits[0]);
        wait_cycles(0, 3);
        in_priority.push_back(write_flits[1]);
        in_priority.push_back(write_flits[0]);
      end
      default: begin
        in_priority.push_back(write_flits[0]);
        in_priority.push_back(snoop_flits[0]);
        in_priority.push_back(snoop_flits[1]);
        in_priority.push_back(write_flits[1]);
      end
    endcase
    wait_event(trk, DEV_WRITE_DATA);
    wait_event(trk, DEV_SNOOP_DATA);
    write_line(line);
    free_line(line);
    trk_busy[trk] = 1'b0;
  endtask

  // Memory data into a reserved line, alone (sent and written) or under
  // partial write data (written)
  task automatic contended_memory(bit merge);
    trk_idx_t              trk;
    txn_id_t               txn;
    int                    line;
    resp_err_e             err;
    beat_data_t            data       [2];
    logic       [BE_W-1:0] be         [2];
    dat_flit_t             write_flits[2];

    get_trk(trk);
    alloc_line(trk, line, merge ? KindWrite : KindMemory);
    buffer_read(trk, line);
    if (merge) begin
      data = '{random_data(), random_data()};
      be   = '{random_be(), random_be()};
      expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
      make_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0, write_flits);
      if ($urandom_range(1) == 0) begin
        in_priority.push_back(write_flits[0]);
        in_priority.push_back(write_flits[1]);
        wait_cycles(0, 2);
        send_memory(trk, line, 1'b1, err);
      end else begin
        send_memory(trk, line, 1'b1, err);
        wait_cycles(0, 2);
        in_priority.push_back(write_flits[0]);
        in_priority.push_back(write_flits[1]);
      end
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
      wait_event(trk, DEV_WRITE_DATA);
      wait_event(trk, DEV_MEM_DATA);
      write_line(line);
      free_line(line);
    end else begin
      send_memory(trk, line, 1'b1, err);
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
      wait_event(trk, DEV_MEM_DATA);
      get_txn(txn);
      send_line(trk, line, 1'b0, txn);
      write_line(line);
      free_line(line);
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
    end
    trk_busy[trk] = 1'b0;
  endtask

  task automatic test_contended();
    int meetings_start;
    int low_start;
    set_directed_traffic();
    meetings_start = r_in_meetings;
    low_start      = rready_low;
    start_background(3);
    active_jobs++;
    for (int round = 0; round < 12; round++) begin
      contended_writeback();
      for (int order = 0; order < 3; order++) contended_merge_snoop(order);
      contended_memory(1'b0);
      contended_memory(1'b1);
    end
    // All at once on their own lines
    for (int round = 0; round < 12; round++) begin
      fork
        contended_writeback();
        contended_merge_snoop($urandom_range(2));
        contended_memory(1'b0);
        contended_memory(1'b1);
      join
    end
    active_jobs--;
    stop_background();
    drain("contended");
    $display("contended: %0d R beats met DAT in, RREADY low %0d cycles",
             r_in_meetings - meetings_start, rready_low - low_start);
  endtask

  // ==========================================================================
  // Line kinds
  // ==========================================================================

  // Both flits of a message that no line of the agent is reserved for, in
  // order ahead of the pool. The model is left alone, because both are dropped.
  task automatic send_stray(dat_op_e opcode, agent_t agent);
    dat_flit_t  flit;
    unexp_log_t expected;
    bit         snoop;
    snoop = (opcode == DAT_SNP_RESP_DATA || opcode == DAT_SNP_RESP_DATA_FWDED);
    for (int beat = 0; beat < 2; beat++) begin
      flit = '0;
      flit.tgt_id = NodeId;
      flit.src_id = 7'd33;
      flit.opcode = opcode;
      flit.txn_id = snoop ? agent_txn(agent) : txn_id_t'(8'h5a);
      flit.dbid = snoop ? '0 : DBID_W'(agent);
      flit.resp = ST_I;
      flit.pass_dirty = snoop;
      flit.data_id = beat[0];
      flit.be = '1;
      flit.data = random_data();
      expected = '{
          is_dat: 1'b1,
          src_id: flit.src_id,
          txn_id: flit.txn_id,
          opcode: {1'b0, flit.opcode}
      };
      unexp_expected.push_back(expected);
      in_priority.push_back(flit);
    end
  endtask

  // Every stray flit logged, and counted once
  task automatic expect_dropped(int count_before, int dropped, string what);
    int waited;
    waited = 0;
    while (unexp_expected.size() != 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (unexp_expected.size() != 0) begin
      fail($sformatf("%s: %0d stray flits not logged", what, unexp_expected.size()));
    end
    if (unexp_count != count_before + dropped) begin
      fail($sformatf(
           "%s: %0d flits counted unexpected, %0d sent", what, unexp_count - count_before, dropped
           ));
    end
  endtask

  // Write and snoop data that name an agent whose line is not reserved for
  // their kind are dropped, and the line then sends or writes only the data
  // it was reserved for
  task automatic test_line_kinds();
    trk_idx_t               trk;
    agent_t                 slot;
    int                     line;
    int                     count_start;
    txn_id_t                txn;
    resp_err_e              err;
    beat_data_t             data        [2];
    logic        [BE_W-1:0] be          [2];
    logic        [BE_W-1:0] full_be     [2];
    atomic_job_t            job;

    full_be = '{'1, '1};
    for (int round = 0; round < 4; round++) begin
      // Line for memory read data
      get_trk(trk);
      alloc_line(trk, line, KindMemory);
      count_start = unexp_count;
      send_stray(DAT_NON_COPY_BACK_WR_DATA, trk);
      send_stray(DAT_COPY_BACK_WR_DATA, trk);
      send_stray(DAT_SNP_RESP_DATA, trk);
      send_stray(DAT_SNP_RESP_DATA_FWDED, trk);
      expect_dropped(count_start, 8, "memory line");
      buffer_read(trk, line);
      send_memory(trk, line, 1'b1, err, 2, 1'b1);
      expect_event(trk, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err);
      wait_event(trk, DEV_MEM_DATA);
      get_txn(txn);
      send_line(trk, line, 1'b1, txn);
      model_owned[line] = 1'b0;
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      trk_busy[trk] = 1'b0;

      // Line for write data
      get_trk(trk);
      alloc_line(trk, line, KindWrite);
      count_start = unexp_count;
      send_stray(DAT_SNP_RESP_DATA, trk);
      expect_dropped(count_start, 2, "write line");
      data = '{random_data(), random_data()};
      be   = '{random_be(), random_be()};
      expect_event(trk, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
      send_in(DAT_NON_COPY_BACK_WR_DATA, trk, line, data, be, ST_I, 1'b0);
      wait_event(trk, DEV_WRITE_DATA);
      write_line(line);
      free_line(line);
      trk_busy[trk] = 1'b0;

      // Line for snoop data
      get_trk(trk);
      alloc_line(trk, line, KindSnoop);
      count_start = unexp_count;
      send_stray(DAT_NON_COPY_BACK_WR_DATA, trk);
      send_stray(DAT_COPY_BACK_WR_DATA, trk);
      expect_dropped(count_start, 4, "snoop line");
      data = '{random_data(), random_data()};
      expect_event(trk, DEV_SNOOP_DATA, ST_I, 1'b0, 1'b0, ERR_OK);
      send_in(DAT_SNP_RESP_DATA, trk, line, data, full_be, ST_I, 1'b0);
      wait_event(trk, DEV_SNOOP_DATA);
      get_txn(txn);
      send_line(trk, line, 1'b1, txn);
      model_owned[line] = 1'b0;
      wait_out_done(txn);
      txn_busy[txn] = 1'b0;
      trk_busy[trk] = 1'b0;

      // Slot line, which takes snoop data alone
      get_slot(slot);
      alloc_line(slot, line, KindSnoop);
      data = '{random_data(), random_data()};
      expect_event(slot, DEV_SNOOP_DATA, ST_I, 1'b1, 1'b0, ERR_OK);
      send_in(DAT_SNP_RESP_DATA, slot, line, data, full_be, ST_I, 1'b1);
      wait_event(slot, DEV_SNOOP_DATA);
      write_line(line);
      free_line(line);
      slot_busy[int'(slot)-SlotBase] = 1'b0;

      // Atomic whose old line is read from memory, as after SnpInvalidate
      get_trk(trk);
      atomic_prepare(trk, AtomicAny, job, KindMemory);
      count_start = unexp_count;
      send_stray(DAT_SNP_RESP_DATA, trk);
      expect_dropped(count_start, 2, "atomic old line");
      atomic_messages(job, HoldMemory, 1'b1);
      release_held(job);
      wait_event(trk, DEV_WRITE_DATA);
      wait_event(trk, DEV_MEM_DATA);
      atomic_run(job);
      atomic_finish(job);
      trk_busy[trk] = 1'b0;
      drain($sformatf("line kinds %0d", round));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    error_count        = 0;
    cycle              = 0;
    idle_cycles        = 0;
    finished_jobs      = 0;
    event_count        = 0;
    w_beats            = 0;
    unexp_count        = 0;
    stream_beats       = 0;
    rbeat_pulses       = 0;
    rbeat_last_pulses  = 0;
    out_hold           = 1'b0;
    out_percent        = 100;
    w_percent          = 100;
    in_percent         = 100;
    r_percent          = 100;
    pulse_percent      = 50;
    amo_delay_percent  = 50;
    amo_delay_max      = 3;
    amo_switch_percent = 25;
    runs_switched      = 0;
    rready_no_stall    = 0;
    early_percent      = 50;
    traffic_fixed      = 1'b0;
    r_in_order         = 1'b0;
    atomic_count       = 0;
    runs_taken         = 0;
    runs_done          = 0;
    runs_waited        = 0;
    last_take_cycle    = -2;
    runs_back_to_back  = 0;
    early_actions      = 0;
    in_during_runs     = 0;
    amo_distance_high  = 0;
    rready_low         = 0;
    rready_faults      = 0;
    out_stall_cycles   = 0;
    w_stall_cycles     = 0;
    stall_faults       = 0;
    out_shown          = 0;
    r_in_meetings      = 0;
    in_take_cycle      = 0;
    unexp_distance     = 0;
    background_on      = 1'b0;
    background_active  = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "buffer";
    if (!$value$plusargs("send_distance=%d", send_distance)) send_distance = SendDistance;
    if (!$value$plusargs("write_distance=%d", write_distance)) write_distance = WriteDistance;
    if (!$value$plusargs("stream_distance=%d", stream_distance)) begin
      stream_distance = StreamDistance;
    end
    if (!$value$plusargs("amo_done_min=%d", amo_done_min)) amo_done_min = AmoDoneMin;
    if (!$value$plusargs("amo_done_max=%d", amo_done_max)) amo_done_max = AmoDoneMax;

    clear_model();
    // Reset falls after time zero, so that every simulator sees its edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      "buffer":     test_buffer();
      "amo_pairs":  test_amo_pairs();
      "r_meets_in": test_r_meets_in();
      "distances":  test_distances();
      "contended":  test_contended();
      "line_kinds": test_line_kinds();
      default:      $fatal(1, "unknown test %s", test_name);
    endcase
    drain("end");

    $display("jobs %0d, events %0d, W beats %0d, unexpected logs %0d, atomics %0d", finished_jobs,
             event_count, w_beats, unexp_count, atomic_count);
    $display("runs %0d taken, %0d done, %0d waited, %0d requested after a take, %0d switched",
             runs_taken, runs_done, runs_waited, runs_back_to_back, runs_switched);
    $display("actions at done %0d; RREADY low with DAT out valid but not stalled %0d cycles",
             early_actions, rready_no_stall);
    $display("RREADY low %0d cycles, %0d outside the rule; stalls %0d DAT out, %0d W", rready_low,
             rready_faults, out_stall_cycles, w_stall_cycles);
    if (runs_taken != runs_done) begin
      fail($sformatf("%0d atomic runs taken, %0d done", runs_taken, runs_done));
    end
    if (test_name != "r_meets_in" && test_name != "contended" && atomic_count == 0) begin
      fail("no atomic ran");
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
