// ============================================================================
// tb_mhn_trk.sv : Flow, order, CompAck and atomic test of mhn_trk
// ============================================================================

module tb_mhn_trk;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int Slots = 28;
  localparam int RandomSlots = 10;
  localparam int RandomCycles = 40000;
  localparam int ResetCycle = 22000;
  localparam int WatchdogLimit = 3000;
  localparam int ReleaseLatency = 10;
  localparam int PriorKinds = 6;
  localparam int Ops = 14;
  localparam node_id_t HomeId = node_id_t'(7'd97);
  localparam int DirLatency = 4;
  localparam int RetryIdleLimit = 2;
  localparam int VictimLines = 12;
  localparam int Never = 32'h7fff_ffff;
  localparam int AckMark = 1000;
  localparam int AckFreeLimit = 6;
  localparam int AmoLatency = 3;

  // Results forced on the next re-install
  localparam int ForceNone = 0;
  localparam int ForceParkOwner = 1;
  localparam int ForceParkRetry = 2;
  localparam int ForceWait = 3;
  localparam int ForceWaitCleared = 4;

  // Re-install WAIT cases: slot held and cleared later, or cleared while the
  // re-install is in the directory, for a tracker and for a CompAck entry
  localparam int WaitCases = 4;
  localparam int WaitHeldTracker = 0;
  localparam int WaitInFlightTracker = 1;
  localparam int WaitHeldEntry = 2;
  localparam int WaitInFlightEntry = 3;
  localparam int WaitHold = 80;
  localparam int WaitResend = 12;

  // Park kinds of a tracker
  localparam int ParkNone = 0;
  localparam int ParkOwner = 1;
  localparam int ParkRetry = 2;
  localparam int ParkWait = 3;

  // Prior state kinds of the directory entry
  localparam int PriorInv = 0;
  localparam int PriorShOther = 1;
  localparam int PriorShListed = 2;
  localparam int PriorExOther = 3;
  localparam int PriorExOwn = 4;
  localparam int PriorCoarse = 5;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  req_trk_alloc_t                 req_trk_alloc;
  logic            [ NUM_TRK-1:0] trk_req_free;
  logic                           req_trk_rsp_valid;
  req_rsp_t                       req_trk_rsp;
  logic                           trk_req_rsp_ready;
  logic                           rsp_out_valid;
  logic                           rsp_out_ready;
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
  logic                           dir_binv_start_valid;
  dir_binv_start_t                dir_binv_start;
  logic            [NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                      binv_dir_pin         [NUM_BINV];
  logic                           trk_snp_job_valid;
  trk_snp_job_t                   trk_snp_job;
  logic                           snp_trk_job_ready;
  logic            [ SNP_JOB_W:0] snp_trk_free_jobs;
  logic                           snp_trk_done_valid;
  snp_trk_done_t                  snp_trk_done;
  logic                           trk_dat_alloc_valid;
  agent_t                         trk_dat_alloc_agent;
  logic                           lost_valid;
  logic                           purge_valid;
  set_idx_t                       purge_set;
  core_id_t                       purge_core;
  dir_ecc_log_t                   lost;
  buf_kind_t                      trk_dat_alloc_kind;
  logic                           trk_dat_amo_valid;
  trk_dat_amo_t                   trk_dat_amo;
  logic                           amo_ready;
  logic                           amo_done_valid;
  trk_idx_t                       amo_done_trk;
  logic                           stream_last;
  logic                           stream_beat;
  dbid_t                          stream_dbid;
  logic                           dat_trk_alloc_ready;
  logic            [DATBUF_W-1:0] dat_trk_alloc_line;
  logic                           trk_dat_send_valid;
  trk_dat_send_t                  trk_dat_send;
  logic                           dat_trk_send_ready;
  logic                           trk_dat_free_valid;
  logic            [DATBUF_W-1:0] trk_dat_free_line;
  logic                           dat_trk_evt_valid;
  dat_trk_evt_t                   dat_trk_evt;
  trk_idx_t                       dat_trk_rid;
  trk_dat_rhdr_t                  trk_dat_rhdr;
  logic                           trk_axi_ar_valid;
  trk_axi_ar_t                    trk_axi_ar;
  logic                           axi_trk_ar_ready;
  logic                           trk_axi_aw_valid;
  trk_axi_aw_t                    trk_axi_aw;
  logic                           axi_trk_aw_ready;
  logic                           axi_trk_b_valid;
  axi_trk_b_t                     axi_trk_b;
  logic                           trk_csr_unexp_valid;
  unexp_log_t                     trk_csr_unexp;
  logic            [     TRK_W:0] trk_csr_active;

  mhn_trk u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strap_node_id         (HomeId),
      .req_trk_alloc         (req_trk_alloc),
      .trk_req_free          (trk_req_free),
      .req_trk_rsp_valid     (req_trk_rsp_valid),
      .req_trk_rsp           (req_trk_rsp),
      .trk_req_rsp_ready     (trk_req_rsp_ready),
      .rsp_out_valid         (rsp_out_valid),
      .rsp_out_ready         (rsp_out_ready),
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
      .dir_trk_lost_valid    (lost_valid),
      .dir_trk_lost          (lost),
      .dir_trk_purge_valid   (purge_valid),
      .dir_trk_purge_set     (purge_set),
      .dir_trk_purge_core    (purge_core),
      .dir_binv_start_valid  (dir_binv_start_valid),
      .dir_binv_start        (dir_binv_start),
      .binv_dir_busy         (binv_dir_busy),
      .binv_dir_pin          (binv_dir_pin),
      .trk_snp_job_valid     (trk_snp_job_valid),
      .trk_snp_job           (trk_snp_job),
      .snp_trk_job_ready     (snp_trk_job_ready),
      .snp_trk_free_jobs     (snp_trk_free_jobs),
      .snp_trk_done_valid    (snp_trk_done_valid),
      .snp_trk_done          (snp_trk_done),
      .csr_stash_en          (1'b0),
      .csr_offline_mask      ('0),
      .trk_snp_offer_valid   (),
      .trk_snp_offer         (),
      .snp_trk_offer_ready   (1'b0),
      .snp_trk_answer_valid  (1'b0),
      .snp_trk_answer        ('0),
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
      .dat_trk_rid           (dat_trk_rid),
      .dat_trk_rlast         (stream_last),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .trk_dat_rdbid         (stream_dbid),
      .dat_trk_rbeat_valid   (stream_beat),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_ready     (amo_ready),
      .dat_trk_amo_done_valid(amo_done_valid),
      .dat_trk_amo_done_trk  (amo_done_trk),
      .trk_axi_ar_valid      (trk_axi_ar_valid),
      .trk_axi_ar            (trk_axi_ar),
      .axi_trk_ar_ready      (axi_trk_ar_ready),
      .trk_axi_aw_valid      (trk_axi_aw_valid),
      .trk_axi_aw            (trk_axi_aw),
      .axi_trk_aw_ready      (axi_trk_aw_ready),
      .axi_trk_b_valid       (axi_trk_b_valid),
      .axi_trk_b             (axi_trk_b),
      .trk_csr_unexp_valid   (trk_csr_unexp_valid),
      .trk_csr_unexp         (trk_csr_unexp),
      .trk_csr_active        (trk_csr_active)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model of each tracker's transaction
  // ==========================================================================

  typedef struct {
    bit          busy;
    bit          atomic;
    req_op_e     op;
    node_id_t    src;
    txn_id_t     txn;
    int          slot;
    int          prior_kind;
    bit          in_dir;
    bit          looked_up;
    int          done_cycle;
    bit          parked;
    int          park_cycle;
    int          park_kind;
    int          wait_slot;
    int          accept_cycle;
    bit          wake_allowed;
    bit          woken;
    int          wake_cycle;
    int          behind_slot;
    bit          reserved;
    int          lock_from;
    loc_t        lock_loc;
    loc_t        lock_prev;
    int          hide_from;
    int          show_from;
    int          hide_pulses;
    int          idle_ports;
    int          lost_ports;
    state_t      prior;
    flow_t flow;
    loc_t        loc;
    bit          has_snoop;
    bit          to_buffer;
    bit          needs_buf;
    bit          job_sent;
    bit          snp_done;
    bit          snp_done_queued;
    bit          fwded;
    bit          snp_data;
    bit          snp_data_sent;
    bit          buf_held;
    bit          buf_used;
    int          buf_line;
    bit          wdata_queued;
    bit          data_in;
    bit          dirty;
    bit          ar_done;
    bit          aw_done;
    bit          bresp_done;
    resp_err_e   bresp_err;
    resp_err_e   data_err;
    bit          rsp1_seen;
    bit          comp2_seen;
    bit          delivered;
    bit          ack_queued;
    bit          ack_sent;
    int          ok_cycle;
    int          alloc_cycle;
    bit          handed;
    bit          slack;
    int          handed_cycle;
    int          entry;
    int          stream_entry;
    bit          lost_owed;
    bit          reinstall;
    int          reinstall_count;
    bit          old_held;
    bit          old_used;
    int          old_line;
    bit          old_in;
    bit          operand_held;
    bit          operand_used;
    int          operand_line;
    bit          operand_in;
    bit          amo_run;
    bit          amo_done;
    bit          write_skipped;
    resp_err_e   read_err;
    bit          final_sent;
    logic [5:0]  offset;
    amo_size_t   size;
    amo_op_e     amo_op;
  } rec_t;

  // Model of each CompAck entry. An entry is claimed by the response that
  // carries its DBID and holds the line once its tracker has been seen free.
  typedef struct {
    bit       claimed;
    bit       held;
    int       trk;
    int       slot;
    loc_t     loc;
    loc_t     lock_prev;
    int       lock_from;
    int       hide_from;
    int       show_from;
    int       hide_pulses;
    bit       parked;
    int       park_kind;
    int       wait_slot;
    bit       wake_allowed;
    bit       woken;
    int       wake_cycle;
    int       accept_cycle;
    node_id_t src;
    state_t   state;
    bit       acked;
    int       ack_cycle;
    bit       lost_owed;
    bit       in_dir;
    int       settle_cycle;
    int       idle_ports;
  } entry_rec_t;

  entry_rec_t ack_entry       [NUM_ACK];
  int         entry_free_since[NUM_ACK];

  rec_t       rec             [NUM_TRK];
  line_t      slot_line       [  Slots];
  int         chain           [  Slots] [$];

  // Model of each back-invalidation slot. A slot on a line of the tracker
  // pool records when it held that line, for the order of arrivals.
  typedef struct {
    bit     busy;
    bit     owner_valid;
    bit     owner_ack;
    int     owner;
    line_t  line;
    int     pool;
    state_t state;
    loc_t   loc;
    int     start_cycle;
    int     cleared_cycle;
    bit     buf_held;
    bit     buf_used;
    int     buf_line;
    bit     job_sent;
    bit     snp_done;
    bit     data_in;
    bit     dirty;
    bit     aw_done;
    bit     clear_sent;
    int     ready_cycle;
  } slot_rec_t;

  slot_rec_t binv            [   NUM_BINV];
  line_t     victim_line     [VictimLines];
  int        hold_start      [      Slots] [$];
  int        hold_end        [      Slots] [$];
  int        hold_slot       [      Slots] [$];
  int        last_wake_cycle;
  loc_t      lock_seen       [   NUM_LOCK];
  bit        lock_wrong      [   NUM_LOCK];

  // Delayed stimulus
  typedef struct {
    int       due;
    trk_idx_t trk;
    req_op_e  opcode;
    node_id_t src_id;
    line_t    line;
    bit       clear;
    int       slot;
    bit       reinstall;
    bit       client_ack;
  } dir_op_t;

  typedef struct {
    int           due;
    dat_trk_evt_t evt;
  } evt_item_t;

  typedef struct {
    int     due;
    agent_t agent;
    bit     fwded;
    bit     data;
    bit     dirty;
  } done_item_t;

  typedef struct {
    int       due;
    trk_idx_t trk;
    int       beat;
  } beat_item_t;

  typedef struct {
    int        due;
    agent_t    agent;
    resp_err_e err;
  } b_item_t;

  typedef struct {
    int        due;
    rsp_flit_t flit;
    bit        unexpected;
  } rsp_item_t;

  typedef struct {
    int       due;
    trk_idx_t trk;
  } amo_item_t;

  typedef struct {
    int due;
    int line;
  } drain_item_t;

  dir_op_t      dir_pipe                       [           $];
  evt_item_t    evt_queue                      [           $];
  done_item_t   done_queue                     [           $];
  beat_item_t   beat_queue                     [           $];
  b_item_t      b_queue                        [           $];
  rsp_item_t    rsp_in_queue                   [           $];
  drain_item_t  drain_queue                    [           $];
  req_rsp_t     intake_queue                   [           $];
  amo_item_t    amo_queue                      [           $];

  // Buffer lines: -1 free, -2 draining, else the owning tracker, or
  // NUM_TRK plus the owning slot
  int           line_owner                     [  NUM_DATBUF];
  int           line_pending                   [  NUM_DATBUF];

  // Scoreboard state
  int           cycle;
  int           error_count;
  int           idle_cycles;
  int           jobs_active;
  bit           pending_alloc;
  trk_idx_t     pending_alloc_trk;
  bit           last_accept;
  trk_dir_req_t last_accept_req;
  bit           last_accept_fast;
  bit           expect_unexp;
  unexp_log_t   expected_unexp;
  bit           unexp_driven;
  bit           rsp_out_taken_q;
  int           rsp_reaction;
  unexp_log_t   unexp_driven_log;
  bit           ar_beat_now;
  int           beat_gap;
  trk_idx_t     ar_beat_trk;
  int           ar_beat_number;
  bit           traffic_on;
  bit           in_reset;
  int           txn_counter;
  bit           intake_busy;

  // Knobs, changed every phase
  int           alloc_percent;
  int           ready_percent;
  int           park_percent;
  int           forced_victim;
  bit           slot_first;
  bit           owners_only;
  bit           force_retry_park;
  int           max_delay;
  bit           ways_only;
  bit           hold_entry_acks;
  int           atomic_percent;
  int           lost_percent;
  int           owner_data_mode;
  resp_err_e    forced_read_err;
  resp_err_e    forced_write_err;
  int           forced_result;
  int           forced_slot;
  int           held_victim;
  int           held_tracker;

  // Test selection
  string        test_name;
  bit           table_on;

  // Coverage of the flow table and of the races
  int           cov_flow                       [         Ops] [PriorKinds];
  int           cov_fwd_owner_gone;
  int           cov_fwd_dirty;
  int           cov_data_to_home;
  int           cov_wb_clean;
  int           cov_wb_dirty;
  int           cov_ack_before_snoop;
  int           cov_park;
  int           cov_wake;
  int           cov_park_owner;
  int           cov_park_retry;
  int           cov_wait;
  int           cov_binv_done;
  int           cov_binv_dirty;
  int           cov_behind_slot;
  int           cov_side_slot;
  int           cov_early_wake;
  int           cov_free_pair;
  int           cov_slot_data;
  int           cov_free_wake;
  int           cov_slot_peak;
  int           cov_kill;
  int           cov_unexp;
  int           cov_buffer_full;
  int           cov_same_cycle;
  int           released_count;
  int           cov_handover_comp;
  int           cov_handover_send;
  int           cov_handover_stream;
  int           cov_table_full;
  int           cov_behind_entry;
  int           cov_entry_ack;
  int           cov_stray_entry_ack;
  int           cov_atomic                     [           4];
  int           cov_atomic_snoop_data;
  int           cov_atomic_read;
  int           cov_atomic_read_err;
  int           cov_atomic_write_err;
  int           cov_atomic_requester_snooped;
  int           cov_lost_trk;
  int           cov_lost_entry;
  int           cov_lost_watch;
  int           cov_entry_wake;
  int           cov_purge_edit;
  int           cov_kept_lost;
  int           cov_claim_meet;
  int           cov_entry_owner_start;
  int           cov_entry_owner_cleared;
  int           cov_purge_reinstall;
  int           cov_entry_park_held;
  int           cov_stream_loss;
  int           cov_stream_loss_carried;
  bit           cov_stream_offsets             [           4];
  bit           cov_watch_offsets              [LOST_WATCH+2];
  bit           cov_entry_watch_offsets        [LOST_WATCH+1];
  int           cov_reinstall_done;
  int           cov_reinstall_park;
  int           cov_reinstall_wait;
  int           cov_reinstall_owner;
  int           cov_entry_ack_before_reinstall;
  int           cov_entry_wait;
  int           cov_entry_park;
  int           cov_wait_case                  [   WaitCases];

  // ==========================================================================
  // Flow table of the architecture
  // ==========================================================================

  function automatic core_id_t pointer(state_t state, int position);
    return state.sharers[position*CORE_W+:CORE_W];
  endfunction

  // A state with a core purged: EX and SH1 of it become INV, SH2 and SH3
  // lose its pointer and the higher pointers move down, COARSE is kept
  function automatic state_t purged(state_t state, core_id_t core);
    state_t   next;
    core_id_t kept  [$];
    int       count;
    next = state;
    count = (state.fmt == FMT_EX || state.fmt == FMT_SH1) ? 1 : (state.fmt == FMT_SH2) ? 2 :
        (state.fmt == FMT_SH3) ? 3 : 0;
    if (count == 0) return state;
    for (int position = 0; position < count; position++) begin
      if (pointer(state, position) != core) kept.push_back(pointer(state, position));
    end
    if (kept.size() == count) return state;
    next.sharers = '0;
    foreach (kept[position]) next.sharers[position*CORE_W+:CORE_W] = kept[position];
    unique case (kept.size())
      0:       next.fmt = FMT_INV;
      1:       next.fmt = FMT_SH1;
      default: next.fmt = FMT_SH2;
    endcase
    return next;
  endfunction

  function automatic bit lists_core(state_t state, core_id_t core);
    case (state.fmt)
      FMT_EX, FMT_SH1: return pointer(state, 0) == core;
      FMT_SH2: return (pointer(state, 0) == core) || (pointer(state, 1) == core);
      FMT_SH3:
      return (pointer(
          state, 0
      ) == core) || (pointer(
          state, 1
      ) == core) || (pointer(
          state, 2
      ) == core);
      default: return 1'b0;
    endcase
  endfunction

  function automatic flow_t expected_flow(req_op_e op, state_t prior, node_id_t requester);
    flow_t    flow;
    core_id_t core;
    bit       present;
    bit       own_ex;
    bit       other_ex;
    core = requester[CORE_W-1:0];
    present = (prior.fmt != FMT_INV);
    own_ex = (prior.fmt == FMT_EX) && (requester < NUM_CORES) && (pointer(prior, 0) == core);
    other_ex = (prior.fmt == FMT_EX) && !own_ex;
    flow = '0;
    flow.next = prior;
    flow.grant = ST_I;
    flow.first_rsp = RSP1_COMP;
    case (op)
      REQ_READ_SHARED: begin
        flow.wait_comp_ack = 1'b1;
        if (other_ex) begin
          flow.snp_op         = SNP_SHARED_FWD;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
          flow.grant          = ST_SC;
          flow.first_rsp      = RSP1_FWD;
        end else begin
          flow.mem_read  = MRD_DIRECT;
          flow.first_rsp = RSP1_COMP_DATA;
          flow.grant     = (present && !own_ex) ? ST_SC : ST_UC;
        end
      end
      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        flow.wait_comp_ack = 1'b1;
        flow.grant         = ST_UC;
        if (op == REQ_MAKE_UNIQUE || (op == REQ_CLEAN_UNIQUE && lists_core(prior, core))) begin
          flow.first_rsp = RSP1_COMP;
          if (present && !own_ex) begin
            flow.snp_op  = SNP_INVALIDATE;
            flow.snp_tgt = TGT_ALL_BUT_R;
          end
        end else if (other_ex) begin
          flow.snp_op    = SNP_UNIQUE_FWD;
          flow.snp_tgt   = TGT_OWNER;
          flow.mem_read  = MRD_IF_NODATA;
          flow.first_rsp = RSP1_FWD;
        end else if (present && !own_ex) begin
          flow.snp_op    = SNP_INVALIDATE;
          flow.snp_tgt   = TGT_ALL_BUT_R;
          flow.mem_read  = MRD_BUFFERED;
          flow.first_rsp = RSP1_COMP_DATA;
        end else begin
          flow.mem_read  = MRD_DIRECT;
          flow.first_rsp = RSP1_COMP_DATA;
        end
      end
      REQ_EVICT: flow.first_rsp = RSP1_COMP;
      REQ_WRITE_BACK_FULL: begin
        flow.first_rsp     = RSP1_COMP_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
      end
      REQ_READ_ONCE: begin
        flow.first_rsp = RSP1_COMP_DATA;
        if (prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_ONCE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
          flow.mem_read       = MRD_IF_NODATA;
        end else begin
          flow.mem_read = MRD_DIRECT;
        end
      end
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        if (op == REQ_WRITE_UNIQUE_PTL && prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_UNIQUE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
        end else if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE: begin
        flow.first_rsp     = RSP1_DBID;
        flow.data_from_req = 1'b1;
        flow.mem_write     = 1'b1;
        flow.mem_read      = MRD_IF_NODATA;
        // The requester's own copy is snooped too
        if (prior.fmt == FMT_EX) begin
          flow.snp_op         = SNP_UNIQUE;
          flow.snp_tgt        = TGT_OWNER;
          flow.snp_owner_data = 1'b1;
        end else if (present) begin
          flow.snp_op  = SNP_INVALIDATE;
          flow.snp_tgt = TGT_ALL;
        end
      end
      default:   ;
    endcase
    return flow;
  endfunction

  function automatic core_id_t other_core(node_id_t requester);
    core_id_t core;
    do core = core_id_t'($urandom_range(NUM_CORES - 1)); while (core == requester[CORE_W-1:0]);
    return core;
  endfunction

  function automatic state_t make_prior(int kind, node_id_t requester);
    state_t   state;
    core_id_t first;
    core_id_t second;
    state  = '0;
    first  = other_core(requester);
    second = other_core(requester);
    case (kind)
      PriorShOther: begin
        state.fmt     = FMT_SH2;
        state.sharers = {6'd0, second, first};
      end
      PriorShListed: begin
        state.fmt     = FMT_SH2;
        state.sharers = {6'd0, first, requester[CORE_W-1:0]};
      end
      PriorExOther: begin
        state.fmt     = FMT_EX;
        state.sharers = {12'd0, first};
      end
      PriorExOwn: begin
        state.fmt     = FMT_EX;
        state.sharers = {12'd0, requester[CORE_W-1:0]};
      end
      PriorCoarse: begin
        state.fmt     = FMT_COARSE;
        state.sharers = SHR_W'($urandom_range(1, 16'hffff));
      end
      default: state = '0;
    endcase
    return state;
  endfunction

  // ==========================================================================
  // Expectations derived from the flow
  // ==========================================================================

  function automatic bit read_to_buffer(flow_t flow);
    return (flow.mem_read == MRD_BUFFERED) ||
        ((flow.first_rsp == RSP1_COMP_DATA) && !flow.wait_comp_ack);
  endfunction

  // Data of the requester's CompData comes from a buffer line
  function automatic bit needs_send(int index);
    return !rec[index].flow.data_from_req && !rec[index].fwded &&
        (rec[index].to_buffer || rec[index].snp_data);
  endfunction

  function automatic bit snoop_over(int index);
    return !rec[index].has_snoop || rec[index].snp_done;
  endfunction

  // Release points of the architecture
  function automatic bit may_release(int index);
    rec_t r;
    bit   buffer_over;
    r = rec[index];
    if (r.atomic) return r.final_sent && !r.old_held && !r.operand_held;
    if (!r.looked_up || r.lost_owed) return 1'b0;
    if (r.handed) return 1'b1;
    buffer_over = !r.buf_held && (!r.needs_buf || r.buf_used);
    case (r.op)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE:
      return r.ack_sent && snoop_over(
          index
      ) && buffer_over && ((r.flow.first_rsp != RSP1_COMP) || r.rsp1_seen) &&
          (!r.dirty || r.aw_done);
      REQ_WRITE_BACK_FULL:
      return r.rsp1_seen && r.data_in && buffer_over && (!r.dirty || r.aw_done);
      REQ_EVICT: return r.rsp1_seen;
      REQ_READ_ONCE: return r.delivered && snoop_over(index) && buffer_over;
      default: return r.comp2_seen && snoop_over(index) && r.aw_done && buffer_over;
    endcase
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic rec_t empty_rec();
    return
    '{
        default: 0,
        op: REQ_READ_SHARED,
        bresp_err: ERR_OK,
        data_err: ERR_OK,
        read_err: ERR_OK,
        amo_op: AMO_ADD,
        behind_slot: -1,
        entry: -1,
        stream_entry: -1
    }
    ;
  endfunction

  int trace_trk = -1;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    error_count++;
  endfunction

  function automatic int delay();
    return cycle + $urandom_range(1, max_delay);
  endfunction

  function automatic set_idx_t set_of(int index);
    return line_set(slot_line[rec[index].slot]);
  endfunction

  function automatic int find_by_txn(node_id_t source, txn_id_t txn);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rec[index].busy && rec[index].src == source && rec[index].txn == txn) return index;
    end
    return -1;
  endfunction

  function automatic bit txn_taken(int index);
    for (int other = 0; other < NUM_TRK; other++) begin
      if (other != index && rec[other].busy && rec[other].src == rec[index].src &&
          rec[other].txn == rec[index].txn) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_entries();
    int count;
    count = 0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!ack_entry[entry].claimed && !ack_entry[entry].held) count++;
    end
    return count;
  endfunction

  // Why tracker index may not hand over with the response formed now, or
  // an empty string when it may
  function automatic string claim_problem(int index);
    if (index < 0 || !rec[index].busy || rec[index].atomic || !rec[index].looked_up) begin
      return "no read flow";
    end
    if (!rec[index].flow.wait_comp_ack) return "no CompAck is wanted";
    if (rec[index].flow.first_rsp == RSP1_FWD) return "a forwarded read";
    if (!snoop_over(index)) return "snoop responses outstanding";
    if (rec[index].dirty && !rec[index].aw_done) return "dirty data not yet written";
    if (rec[index].lost_owed) return "a re-install owed";
    if (rec[index].handed || rec[index].stream_entry >= 0) return "a second claim";
    return "";
  endfunction

  // The response of tracker index, formed in cycle when, carries the DBID of
  // entry. The table offers its lowest free entry, registered, so an entry
  // freed in the two cycles before may still be passed over.
  function automatic void claim(int index, dbid_t dbid, string what, int when);
    int    entry;
    string problem;
    entry   = dbid - ACK_DBID_BASE;
    problem = claim_problem(index);
    if (problem != "") begin
      fail($sformatf(
           "%s of tracker %0d claims CompAck entry %0d with %s", what, index, entry, problem));
      return;
    end
    if (ack_entry[entry].claimed || ack_entry[entry].held) begin
      fail($sformatf("%s of tracker %0d claims CompAck entry %0d, which is busy", what, index, entry
           ));
      return;
    end
    for (int lower = 0; lower < entry; lower++) begin
      if (!ack_entry[lower].claimed && !ack_entry[lower].held &&
          entry_free_since[lower] <= when - 2) begin
        fail($sformatf(
             "%s of tracker %0d claims CompAck entry %0d while entry %0d is free",
             what,
             index,
             entry,
             lower
             ));
        break;
      end
    end
    ack_entry[entry] = '{
        default: 0,
        claimed: 1'b1,
        trk: index,
        slot: rec[index].slot,
        loc: rec[index].lock_loc,
        lock_prev: '0,
        src: rec[index].src,
        state: rec[index].flow.next
    };
    rec[index].entry = entry;
  endfunction

  function automatic void hand_over(int index, int when);
    rec[index].handed       = 1'b1;
    rec[index].handed_cycle = when;
  endfunction

  // A response that could have claimed went out with the tracker index
  function automatic void note_no_claim(int index);
    if (claim_problem(index) == "" && free_entries() == 0) cov_table_full++;
  endfunction

  // ==========================================================================
  // Back-invalidation model
  // ==========================================================================

  function automatic int busy_slot_of(line_t line);
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv[slot].busy && binv[slot].line == line) return slot;
    end
    return -1;
  endfunction

  // Slot that held pool line pool in cycle when, which takes arrivals that
  // find no tracker of the line
  function automatic int slot_held(int pool, int when);
    for (int position = 0; position < hold_start[pool].size(); position++) begin
      if (hold_start[pool][position] <= when && when < hold_end[pool][position]) begin
        return hold_slot[pool][position];
      end
    end
    return -1;
  endfunction

  // A tracker that has looked up, or whose lookup is in flight, holds its
  // line against a back-invalidation
  function automatic bit line_locked(line_t line);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rec[index].busy) continue;
      if (slot_line[rec[index].slot] != line) continue;
      if (rec[index].looked_up || rec[index].in_dir || rec[index].reserved) return 1'b1;
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if ((ack_entry[entry].claimed || ack_entry[entry].held) &&
          slot_line[ack_entry[entry].slot] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int pick_free_slot();
    int choice[$];
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (!binv[slot].busy && binv[slot].cleared_cycle < cycle) choice.push_back(slot);
    end
    if (choice.size() == 0) return -1;
    return choice[$urandom_range(choice.size()-1)];
  endfunction

  // A line of the victim pool, or now and then a pool line that no tracker holds
  function automatic int pick_victim(output line_t line);
    int pool;
    if (forced_victim >= 0) begin
      line = slot_line[forced_victim];
      return (busy_slot_of(line) < 0 && !line_locked(line)) ? forced_victim : -2;
    end
    if ($urandom_range(1) == 0 && !slot_first) begin
      int first;
      first = $urandom_range(RandomSlots - 1);
      for (int offset = 0; offset < RandomSlots; offset++) begin
        pool = (first + offset) % RandomSlots;
        line = slot_line[pool];
        if (busy_slot_of(line) < 0 && !line_locked(line)) return pool;
      end
    end
    for (int attempt = 0; attempt < VictimLines; attempt++) begin
      line = victim_line[$urandom_range(VictimLines-1)];
      if (busy_slot_of(line) < 0) return -1;
    end
    return -2;
  endfunction

  // A parked tracker without a slot needs a wake event still to come
  function automatic bit wake_coming(int parking);
    for (int slot = 0; slot < NUM_BINV; slot++) if (binv[slot].busy) return 1'b1;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (index != parking && rec[index].busy && rec[index].lock_loc.valid) return 1'b1;
    end
    for (int entry = 0; entry < NUM_ACK; entry++) if (ack_entry[entry].held) return 1'b1;
    return 1'b0;
  endfunction

  // A lock drop or a CLEARED response in cycle when. Trackers whose lookup
  // was accepted before it may retry, and those whose lookup read the locks
  // before it must.
  function automatic void note_wake(int when);
    if (trace_trk >= 0) $display("T %0d wake event of cycle %0d", cycle, when);
    if (when > last_wake_cycle) last_wake_cycle = when;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rec[index].busy) continue;
      if (!(rec[index].in_dir || rec[index].park_kind == ParkRetry)) continue;
      if (when >= rec[index].accept_cycle) rec[index].wake_allowed = 1'b1;
      if (when >= rec[index].accept_cycle + 2 && !rec[index].woken) begin
        rec[index].woken      = 1'b1;
        rec[index].wake_cycle = when;
        rec[index].idle_ports = 0;
        rec[index].lost_ports = 0;
        if (rec[index].park_kind == ParkRetry) cov_wake++;
      end
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!ack_entry[entry].held) continue;
      if (!(ack_entry[entry].in_dir || ack_entry[entry].park_kind == ParkRetry)) continue;
      if (when >= ack_entry[entry].accept_cycle) ack_entry[entry].wake_allowed = 1'b1;
      if (when >= ack_entry[entry].accept_cycle + 2 && !ack_entry[entry].woken) begin
        ack_entry[entry].woken      = 1'b1;
        ack_entry[entry].wake_cycle = when;
        ack_entry[entry].idle_ports = 0;
        if (ack_entry[entry].park_kind == ParkRetry) cov_entry_wake++;
      end
    end
  endfunction

  // A tracker lock drops the cycle after the completion that is the wake
  // event, and a table lock in the cycle of its wake pulse. A hand-over
  // moves the lock to the entry and frees nothing, so it wakes no one.
  task automatic observe_wakes();
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (lock_seen[index].valid && trk_dir_lock[index].loc != lock_seen[index]) begin
        if (index >= NUM_TRK) note_wake(cycle);
        else if (!(rec[index].handed && !trk_dir_lock[index].loc.valid)) note_wake(cycle - 1);
      end
      lock_seen[index] = trk_dir_lock[index].loc;
    end
  endtask

  function automatic void queue_ack(int index);
    rsp_item_t item;
    if (!rec[index].flow.wait_comp_ack || rec[index].ack_queued) return;
    rec[index].ack_queued = 1'b1;
    item.due = delay();
    item.unexpected = 1'b0;
    item.flit = '0;
    item.flit.tgt_id = HomeId;
    item.flit.src_id = rec[index].src;
    item.flit.txn_id = rec[index].txn;
    item.flit.opcode = RSP_COMP_ACK;
    item.flit.dbid = rec[index].handed ? ack_dbid(ack_idx_t'(rec[index].entry)) : dbid_t'(index);
    rsp_in_queue.push_back(item);
  endfunction

  // The CompAck of a handed-over response goes to the entry, whose tracker
  // may already serve another request
  function automatic void queue_entry_ack(int entry, txn_id_t txn);
    rsp_item_t item;
    item.due         = delay();
    item.unexpected  = 1'b0;
    item.flit        = '0;
    item.flit.tgt_id = HomeId;
    item.flit.src_id = ack_entry[entry].src;
    item.flit.txn_id = txn;
    item.flit.opcode = RSP_COMP_ACK;
    item.flit.dbid   = ack_dbid(ack_idx_t'(entry));
    rsp_in_queue.push_back(item);
  endfunction

  function automatic resp_err_e final_err(int index);
    return (rec[index].read_err != ERR_OK) ? rec[index].read_err : rec[index].bresp_err;
  endfunction

  function automatic void queue_event(int index, dat_evt_e kind, cstate_e resp, bit pass_dirty,
                                      bit fwded, resp_err_e err, int due);
    evt_item_t item;
    if (index == trace_trk) $display("T %0d queue event %s due %0d", cycle, kind.name(), due);
    item.due = due;
    item.evt.agent = (index >= NUM_TRK) ? agent_of_binv(binv_idx_t'(index - NUM_TRK)) :
        agent_of_trk(trk_idx_t'(index));
    item.evt.kind = kind;
    item.evt.resp = resp;
    item.evt.pass_dirty = pass_dirty;
    item.evt.fwded = fwded;
    item.evt.err = err;
    evt_queue.push_back(item);
  endfunction

  function automatic void give_up_line(int line);
    drain_item_t item;
    line_owner[line] = -2;
    item.line = line;
    item.due = delay();
    drain_queue.push_back(item);
  endfunction

  function automatic void clear_models();
    for (int index = 0; index < NUM_TRK; index++) rec[index] = empty_rec();
    for (int index = 0; index < NUM_LOCK; index++) lock_seen[index] = '0;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      ack_entry[entry]        = '{default: 0, loc: '0, lock_prev: '0, state: '0, src: '0};
      entry_free_since[entry] = cycle;
    end
    amo_queue.delete();
    for (int slot = 0; slot < Slots; slot++) begin
      chain[slot].delete();
      hold_start[slot].delete();
      hold_end[slot].delete();
      hold_slot[slot].delete();
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      binv[slot] = '{
          default: 0,
          cleared_cycle: -1,
          ready_cycle: -1,
          pool: -1,
          state: '0,
          loc: '0,
          line: '0
      };
    end
    last_wake_cycle = -1;
    for (int line = 0; line < NUM_DATBUF; line++) begin
      line_owner[line]   = -1;
      line_pending[line] = 0;
    end
    dir_pipe.delete();
    evt_queue.delete();
    done_queue.delete();
    beat_queue.delete();
    b_queue.delete();
    rsp_in_queue.delete();
    drain_queue.delete();
    intake_queue.delete();
    jobs_active = 0;
    pending_alloc = 1'b0;
    last_accept = 1'b0;
    expect_unexp = 1'b0;
    unexp_driven = 1'b0;
    rsp_out_taken_q = 1'b1;
    rsp_reaction = -1;
    ar_beat_now = 1'b0;
    intake_busy = 1'b0;
  endfunction

  // ==========================================================================
  // Release and lock checks
  // ==========================================================================

  task automatic check_releases();
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rec[index].busy && trk_req_free[index] && rec[index].alloc_cycle != cycle) begin
        if (!may_release(index)) begin
          fail($sformatf(
               "tracker %0d (%s) released before its release point", index, rec[index].op.name()));
        end
        if (chain[rec[index].slot].size() == 0 || chain[rec[index].slot][0] != index) begin
          fail($sformatf("tracker %0d released but is not head of its line", index));
        end else begin
          void'(chain[rec[index].slot].pop_front());
          if (rec[index].handed) chain[rec[index].slot].push_front(AckMark + rec[index].entry);
        end
        if (rec[index].buf_held || rec[index].old_held || rec[index].operand_held) begin
          fail($sformatf("tracker %0d released holding a line", index));
        end
        if (rec[index].hide_from != 0 && (cycle < rec[index].hide_from + LOST_WATCH ||
                                          cycle > rec[index].hide_from + LOST_WATCH +
                                              rec[index].hide_pulses)) begin
          fail($sformatf(
               "tracker %0d freed %0d cycles after it hid its lock (%0d lost pulses between)",
               index,
               cycle - rec[index].hide_from,
               rec[index].hide_pulses
               ));
        end
        if (rec[index].hide_from == 0 && !rec[index].handed && rec[index].lock_loc.valid &&
            !rec[index].lock_loc.in_vic && cycle > rec[index].lock_from) begin
          fail($sformatf("tracker %0d freed without hiding its lock first", index));
        end
        if (rec[index].handed) begin
          if (cycle != rec[index].handed_cycle + 1 &&
              !(rec[index].slack && cycle == rec[index].handed_cycle + 2)) begin
            fail($sformatf(
                 "tracker %0d freed %0d cycles after its hand-over",
                 index,
                 cycle - rec[index].handed_cycle - 1
                 ));
          end
          ack_entry[rec[index].entry].held      = 1'b1;
          ack_entry[rec[index].entry].lock_from = 0;
        end
        rec[index].busy = 1'b0;
        released_count++;
        idle_cycles = 0;
      end else if (rec[index].busy && rec[index].handed &&
                   cycle == rec[index].handed_cycle + 2 + rec[index].slack) begin
        fail($sformatf("tracker %0d not freed in its hand-over cycle", index));
      end else if (rec[index].busy && may_release(index)) begin
        if (rec[index].ok_cycle < 0) rec[index].ok_cycle = cycle;
        else if (cycle - rec[index].ok_cycle > ReleaseLatency + LOST_WATCH +
                 rec[index].hide_pulses) begin
          fail($sformatf(
               "tracker %0d (%s) not released %0d cycles after its release point",
               index,
               rec[index].op.name(),
               ReleaseLatency
               ));
          rec[index].ok_cycle = cycle;
        end
      end else if (rec[index].busy) begin
        // A lost entry can take a tracker back from its release point
        rec[index].ok_cycle = -1;
      end
    end
  endtask

  // A lock moves at each DONE response and is taken at the CLEARED response
  // that names the tracker as owner, both from the next cycle
  task automatic check_locks();
    loc_t expected;
    for (int index = 0; index < NUM_TRK; index++) begin
      expected = '0;
      if (rec[index].busy) begin
        expected = (cycle >= rec[index].lock_from) ? rec[index].lock_loc : rec[index].lock_prev;
      end
      // A finished tracker hides a main-array lock while it watches for lost
      // pulses, and shows it again from the cycle after a pulse names it
      if (rec[index].busy && expected.valid && !expected.in_vic && !rec[index].handed &&
          cycle >= rec[index].lock_from && cycle >= rec[index].show_from &&
          may_release(
              index
          )) begin
        if (trk_dir_lock[index].loc.valid === 1'b0 && rec[index].hide_from == 0) begin
          rec[index].hide_from   = cycle;
          rec[index].hide_pulses = 0;
        end
      end
      if (rec[index].busy && (rec[index].hide_from != 0 || cycle < rec[index].show_from)) begin
        expected.valid = 1'b0;
      end
      // A wrong lock is reported once until it is right again
      if (trk_dir_lock[index].loc !== expected) begin
        if (!lock_wrong[index]) begin
          fail($sformatf(
               "lock of tracker %0d is %p, expected %p", index, trk_dir_lock[index].loc, expected));
        end
        lock_wrong[index] = 1'b1;
        continue;
      end
      lock_wrong[index] = 1'b0;
      if (expected.valid && trk_dir_lock[index].set !== line_set(slot_line[rec[index].slot])) begin
        fail($sformatf("lock set of tracker %0d is wrong", index));
      end
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      loc_t seen;
      bit   may_drop;
      seen     = trk_dir_lock[NUM_TRK+entry].loc;
      expected = '0;
      if (ack_entry[entry].held) begin
        expected = (cycle >= ack_entry[entry].lock_from) ? ack_entry[entry].loc :
            ack_entry[entry].lock_prev;
        if (ack_entry[entry].hide_from != 0 || cycle < ack_entry[entry].show_from) begin
          expected.valid = 1'b0;
        end
      end
      may_drop = ack_entry[entry].held && ack_entry[entry].acked && !ack_entry[entry].lost_owed &&
          !ack_entry[entry].in_dir;
      // The location of an invalid entry lock is not defined
      if ((expected.valid ? (seen !== expected) : (seen.valid !== 1'b0)) &&
          !(may_drop && seen.valid === 1'b0)) begin
        if (!lock_wrong[NUM_TRK+entry]) begin
          fail($sformatf("lock of CompAck entry %0d is %p, expected %p", entry, seen, expected));
        end
        lock_wrong[NUM_TRK+entry] = 1'b1;
        continue;
      end
      lock_wrong[NUM_TRK+entry] = 1'b0;
      if (seen.valid && trk_dir_lock[NUM_TRK+entry].set !== line_set(
              slot_line[ack_entry[entry].slot]
          )) begin
        fail($sformatf("lock set of CompAck entry %0d is wrong", entry));
      end
    end
  endtask

  // An acknowledged entry frees once no re-install is owed, which shows as
  // its lock going invalid, and its chain successor becomes head
  task automatic observe_entries();
    int slot;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!ack_entry[entry].held || !ack_entry[entry].acked) continue;
      if (ack_entry[entry].lost_owed || ack_entry[entry].in_dir) continue;
      slot = ack_entry[entry].slot;
      // A main-array lock is hidden for the watch before the entry frees
      if (trk_dir_lock[NUM_TRK+entry].loc.valid === 1'b0 && ack_entry[entry].hide_from == 0 &&
          cycle >= ack_entry[entry].show_from && ack_entry[entry].loc.valid &&
          !ack_entry[entry].loc.in_vic && cycle > ack_entry[entry].lock_from) begin
        ack_entry[entry].hide_from   = cycle;
        ack_entry[entry].hide_pulses = 0;
      end
      if (ack_entry[entry].hide_from != 0 && u_dut.u_handover.u_ack.status_q[entry] != 0 &&
          cycle > ack_entry[entry].hide_from + LOST_WATCH + ack_entry[entry].hide_pulses) begin
        fail($sformatf(
             "CompAck entry %0d still watching %0d cycles after it hid its lock",
             entry,
             cycle - ack_entry[entry].hide_from
             ));
        ack_entry[entry].hide_from = cycle;
      end
      if (u_dut.u_handover.u_ack.status_q[entry] == 0) begin
        if (ack_entry[entry].hide_from != 0 && cycle < ack_entry[entry].hide_from + LOST_WATCH) begin
          fail($sformatf(
               "CompAck entry %0d freed %0d cycles after it hid its lock",
               entry,
               cycle - ack_entry[entry].hide_from
               ));
        end
        if (chain[slot].size() == 0 || chain[slot][0] != AckMark + entry) begin
          fail($sformatf("CompAck entry %0d freed but is not head of its line", entry));
        end else begin
          void'(chain[slot].pop_front());
        end
        ack_entry[entry]        = '{default: 0, loc: '0, lock_prev: '0, state: '0, src: '0};
        entry_free_since[entry] = cycle;
        cov_entry_ack++;
        idle_cycles = 0;
      end else if (cycle - ack_entry[entry].settle_cycle == AckFreeLimit + LOST_WATCH +
                   ack_entry[entry].hide_pulses) begin
        fail($sformatf("CompAck entry %0d still holds its line after its CompAck", entry));
      end
    end
  endtask

  // Busy bits and pins of the slots, from the cycle after the start to the
  // CLEARED response
  task automatic check_slots();
    bit expected;
    int ready_to_free;
    int busy_count;
    ready_to_free = 0;
    busy_count    = 0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv[slot].busy) busy_count++;
      if (binv[slot].busy && binv[slot].snp_done && binv[slot].buf_held &&
          (!binv[slot].dirty || binv[slot].aw_done)) begin
        ready_to_free++;
      end
    end
    if (ready_to_free > 1) cov_free_pair++;
    if (busy_count > cov_slot_peak) cov_slot_peak = busy_count;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      expected = binv[slot].busy && cycle > binv[slot].start_cycle;
      if (binv_dir_busy[slot] !== expected) begin
        fail($sformatf("busy bit of slot %0d is %b", slot, binv_dir_busy[slot]));
      end
      if (binv_dir_pin[slot].valid !== expected) begin
        fail($sformatf("pin of slot %0d valid %b", slot, binv_dir_pin[slot].valid));
      end else if (expected && (binv_dir_pin[slot].loc !== binv[slot].loc ||
                                binv_dir_pin[slot].set !== line_set(
              binv[slot].line
          ))) begin
        fail($sformatf("pin of slot %0d is %p", slot, binv_dir_pin[slot]));
      end
    end
  endtask

  // ==========================================================================
  // Allocation and directory port
  // ==========================================================================

  // The allocation of the previous cycle joins its chain after that cycle's
  // releases, which is the rule for an arrival meeting a completion
  task automatic settle_alloc();
    int slot;
    bit chained;
    if (!pending_alloc) return;
    pending_alloc = 1'b0;
    slot    = rec[pending_alloc_trk].slot;
    chained = (chain[slot].size() != 0);
    if (chained && chain[slot][$] >= AckMark) cov_behind_entry++;
    // A CLEARED response seen in this cycle has already woken the arrival
    if (!chained && slot_held(slot, cycle - 1) >= 0) begin
      chained = 1'b1;
      if (binv[slot_held(slot, cycle-1)].busy) begin
        rec[pending_alloc_trk].behind_slot = slot_held(slot, cycle - 1);
      end
      cov_behind_slot++;
    end
    chain[slot].push_back(pending_alloc_trk);
    if (last_accept && last_accept_fast && last_accept_req.trk == pending_alloc_trk) begin
      if (chained != trk_dir_kill) begin
        fail($sformatf(
             "kill %b for tracker %0d, chained %b", trk_dir_kill, pending_alloc_trk, chained));
      end
      if (chained) cov_kill++;
    end
  endtask

  task automatic settle_lookup();
    int index;
    if (!last_accept) begin
      if (trk_dir_kill) fail("kill without a lookup in the previous cycle");
      return;
    end
    last_accept = 1'b0;
    index = last_accept_req.trk;
    if (last_accept_req.op == DIR_OP_REINSTALL) begin
      if (trk_dir_kill) fail($sformatf("re-install of client %0d cancelled", index));
      return;
    end
    if (trk_dir_kill) begin
      for (int position = 0; position < dir_pipe.size(); position++) begin
        if (!dir_pipe[position].clear && !dir_pipe[position].reinstall &&
            dir_pipe[position].trk == last_accept_req.trk) begin
          dir_pipe.delete(position);
          break;
        end
      end
      rec[index].in_dir = 1'b0;
      return;
    end
    if (chain[rec[index].slot].size() == 0 || chain[rec[index].slot][0] != index) begin
      fail($sformatf("lookup of tracker %0d while it is not head of its line", index));
    end
    if (rec[index].behind_slot >= 0) begin
      fail($sformatf(
           "lookup of tracker %0d before the CLEARED of slot %0d", index, rec[index].behind_slot));
    end
  endtask

  task automatic check_dir_request();
    dir_op_t op;
    int      index;
    int      slot;
    if (!(trk_dir_req_valid && dir_trk_req_ready)) return;
    if (trk_dir_req.op == DIR_OP_CLEAR) begin
      check_clear_request();
      return;
    end
    if (trk_dir_req.op == DIR_OP_REINSTALL) begin
      check_reinstall_request();
      return;
    end
    index = trk_dir_req.trk;
    if (trk_dir_req.op != DIR_OP_LOOKUP) fail("directory operation other than a lookup or clear");
    if (rec[index].in_dir) fail($sformatf("second lookup of tracker %0d in flight", index));
    if (rec[index].looked_up) fail($sformatf("lookup of tracker %0d after its flow began", index));
    if ((u_dut.entry_phase[index] == mhn_trk_pkg::PH_LOOKUP_REPLAY) != rec[index].parked) begin
      fail($sformatf(
           "tracker %0d sent as a replay %b, parked %b",
           index,
           u_dut.entry_phase[index] == mhn_trk_pkg::PH_LOOKUP_REPLAY,
           rec[index].parked
           ));
    end
    if (rec[index].parked && !rec[index].wake_allowed) begin
      fail($sformatf(
           "tracker %0d (park kind %0d) retried before its wake event", index, rec[index].park_kind
           ));
    end

    // Clears go first, once a finished slot has had time to ask
    for (slot = 0; slot < NUM_BINV; slot++) begin
      if (binv[slot].busy && !binv[slot].clear_sent && binv[slot].ready_cycle >= 0 &&
          cycle > binv[slot].ready_cycle + 2) begin
        fail($sformatf("lookup of tracker %0d went ahead of the clear of slot %0d", index, slot));
      end
    end
    last_accept             = 1'b1;
    last_accept_req         = trk_dir_req;
    last_accept_fast        = (rec[index].alloc_cycle == cycle);
    rec[index].in_dir       = 1'b1;
    rec[index].parked       = 1'b0;
    rec[index].park_kind    = ParkNone;
    rec[index].woken        = 1'b0;
    rec[index].wake_allowed = (last_wake_cycle >= cycle);
    rec[index].accept_cycle = cycle;
    op.due                  = cycle + DirLatency;
    op.trk                  = trk_dir_req.trk;
    op.opcode               = trk_dir_req.opcode;
    op.src_id               = trk_dir_req.src_id;
    op.line                 = trk_dir_req.line;
    op.clear                = 1'b0;
    op.slot                 = 0;
    op.reinstall            = 1'b0;
    op.client_ack           = 1'b0;
    dir_pipe.push_back(op);
  endtask

  // A re-install names its client and carries the state that the client's
  // lookup wrote
  task automatic check_reinstall_request();
    dir_op_t op;
    int      index;
    int      entry;
    index = trk_dir_req.trk;
    entry = trk_dir_req.trk[ACK_W-1:0];
    if (trk_dir_req.client_ack) begin
      if (!ack_entry[entry].held || !ack_entry[entry].lost_owed || ack_entry[entry].in_dir) begin
        fail($sformatf("re-install of CompAck entry %0d, which owes none", entry));
      end else if (trk_dir_req.line != slot_line[ack_entry[entry].slot] ||
                   trk_dir_req.state != ack_entry[entry].state) begin
        fail($sformatf("re-install fields of CompAck entry %0d are wrong", entry));
      end
      if (ack_entry[entry].parked && !ack_entry[entry].wake_allowed) begin
        fail($sformatf(
             "re-install of CompAck entry %0d (park kind %0d) before its wake event",
             entry,
             ack_entry[entry].park_kind
             ));
      end
      ack_entry[entry].in_dir       = 1'b1;
      ack_entry[entry].parked       = 1'b0;
      ack_entry[entry].park_kind    = ParkNone;
      ack_entry[entry].woken        = 1'b0;
      ack_entry[entry].wake_allowed = (last_wake_cycle >= cycle);
      ack_entry[entry].accept_cycle = cycle;
    end else begin
      if (rec[index].busy && rec[index].stream_entry >= 0 && !rec[index].handed) begin
        fail($sformatf("re-install of tracker %0d between the beats of its CompData", index));
      end
      if (!rec[index].busy || !rec[index].lost_owed || rec[index].in_dir) begin
        fail($sformatf("re-install of tracker %0d, which owes none", index));
      end else if (trk_dir_req.line != slot_line[rec[index].slot] ||
                   trk_dir_req.state != rec[index].flow.next) begin
        fail($sformatf("re-install fields of tracker %0d are wrong", index));
      end
      if (rec[index].parked && !rec[index].wake_allowed) begin
        fail($sformatf(
             "re-install of tracker %0d (park kind %0d) before its wake event",
             index,
             rec[index].park_kind
             ));
      end
      rec[index].in_dir       = 1'b1;
      rec[index].parked       = 1'b0;
      rec[index].park_kind    = ParkNone;
      rec[index].woken        = 1'b0;
      rec[index].wake_allowed = (last_wake_cycle >= cycle);
      rec[index].accept_cycle = cycle;
      rec[index].reinstall_count++;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv[slot].busy && !binv[slot].clear_sent && binv[slot].ready_cycle >= 0 &&
          cycle > binv[slot].ready_cycle + 2) begin
        fail($sformatf("re-install went ahead of the clear of slot %0d", slot));
      end
    end
    last_accept      = 1'b1;
    last_accept_req  = trk_dir_req;
    last_accept_fast = 1'b0;
    op.due           = cycle + DirLatency;
    op.trk           = trk_dir_req.trk;
    op.opcode        = trk_dir_req.opcode;
    op.src_id        = trk_dir_req.src_id;
    op.line          = trk_dir_req.line;
    op.clear         = 1'b0;
    op.slot          = 0;
    op.reinstall     = 1'b1;
    op.client_ack    = trk_dir_req.client_ack;
    dir_pipe.push_back(op);
  endtask

  // Locks that name the lost way in the pulse cycle owe a re-install. A
  // tracker that hands over in that cycle passes the debt to its entry.
  // A purge operation accepted at the directory port removes its core from
  // the state that every tracker and CompAck entry of the set keeps for a
  // re-install
  task automatic observe_purge();
    if (!purge_valid) return;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rec[index].busy || !rec[index].looked_up || rec[index].atomic) continue;
      if (line_set(slot_line[rec[index].slot]) != purge_set) continue;
      if (lists_core(rec[index].flow.next, purge_core)) cov_purge_edit++;
      rec[index].flow.next = purged(rec[index].flow.next, purge_core);
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!(ack_entry[entry].claimed || ack_entry[entry].held)) continue;
      if (line_set(slot_line[ack_entry[entry].slot]) != purge_set) continue;
      if (lists_core(ack_entry[entry].state, purge_core)) cov_purge_edit++;
      ack_entry[entry].state = purged(ack_entry[entry].state, purge_core);
    end
    purge_valid <= 1'b0;
  endtask

  task automatic drive_purge_on(int pick, core_id_t core);
    purge_valid <= 1'b1;
    purge_set   <= trk_dir_lock[pick].set;
    purge_core  <= core;
  endtask

  // Claims of a Comp, a buffer send and a first streamed beat that meet in
  // one cycle, with an entry offered. The claims and their DBIDs are checked
  // by the response checks, and the count shows that the case ran.
  task automatic observe_claim_meet();
    int candidates;
    if (!u_dut.u_handover.ack_offer_valid) return;
    candidates = int'(|(u_dut.rsp_sent & u_dut.entry_handover_ready)) +
        int'(|(u_dut.send_accepted & u_dut.entry_handover_ready)) +
        int'(stream_beat && !stream_last && u_dut.entry_stream_ready[dat_trk_rid]);
    if (candidates >= 2) cov_claim_meet++;
  endtask

  task automatic observe_lost();
    loc_t loc;
    int   entry;
    if (!lost_valid) return;
    for (int index = 0; index < NUM_LOCK; index++) begin
      loc = trk_dir_lock[index].loc;
      // A hidden lock still matches, and is shown again from the next cycle
      if (index < NUM_TRK && rec[index].busy && !rec[index].handed && !trk_req_free[index] &&
          cycle >= rec[index].lock_from && rec[index].lock_loc.valid &&
          !rec[index].lock_loc.in_vic && trk_dir_lock[index].loc.valid === 1'b0) begin
        if (rec[index].hide_from != 0) rec[index].hide_pulses++;
        loc = rec[index].lock_loc;
        if (loc.valid && !loc.in_vic && trk_dir_lock[index].set == lost.set &&
            loc.index == lost.way) begin
          rec[index].hide_from = 0;
          rec[index].show_from = cycle + 1;
          cov_lost_watch++;
        end
      end
      if (index >= NUM_TRK && ack_entry[index-NUM_TRK].held && ack_entry[index-NUM_TRK].acked &&
          u_dut.u_handover.u_ack.status_q[index-NUM_TRK] != 0 &&
          cycle > ack_entry[index-NUM_TRK].lock_from && ack_entry[index-NUM_TRK].loc.valid &&
          !ack_entry[index-NUM_TRK].loc.in_vic && trk_dir_lock[index].loc.valid === 1'b0) begin
        entry = index - NUM_TRK;
        if (ack_entry[entry].hide_from != 0) ack_entry[entry].hide_pulses++;
        loc = ack_entry[entry].loc;
        if (loc.valid && !loc.in_vic && trk_dir_lock[index].set == lost.set &&
            loc.index == lost.way) begin
          ack_entry[entry].hide_from = 0;
          ack_entry[entry].show_from = cycle + 1;
          cov_lost_watch++;
        end
      end
      if (!(loc.valid === 1'b1 && !loc.in_vic && trk_dir_lock[index].set == lost.set &&
            loc.index == lost.way)) begin
        continue;
      end
      if (index >= NUM_TRK) begin
        entry = index - NUM_TRK;
        ack_entry[entry].lost_owed = 1'b1;
        ack_entry[entry].idle_ports = 0;
        cov_lost_entry++;
      end else if (rec[index].handed && rec[index].handed_cycle == cycle) begin
        ack_entry[rec[index].entry].lost_owed  = 1'b1;
        ack_entry[rec[index].entry].idle_ports = 0;
        cov_lost_entry++;
      end else if (rec[index].busy && rec[index].reserved && !rec[index].looked_up) begin
        // A location kept by a CLEARED response holds nothing of the line
        // yet, so its loss needs no re-install. The replay goes elsewhere.
        rec[index].reserved = 1'b0;
        cov_kept_lost++;
      end else if (rec[index].busy && !rec[index].lost_owed && rec[index].stream_entry >= 0) begin
        // A streaming tracker keeps the loss for its entry
        rec[index].lost_owed = 1'b1;
        cov_stream_loss++;
      end else if (rec[index].busy && !rec[index].lost_owed) begin
        rec[index].lost_owed    = 1'b1;
        rec[index].parked       = 1'b1;
        rec[index].park_kind    = ParkNone;
        rec[index].woken        = 1'b1;
        rec[index].wake_allowed = 1'b1;
        rec[index].wake_cycle   = cycle;
        rec[index].idle_ports   = 0;
        rec[index].lost_ports   = 0;
        cov_lost_trk++;
      end
    end
  endtask

  // An entry that owes a re-install takes the port ahead of the trackers
  task automatic check_entry_port();
    bit port_idle;
    port_idle = dir_trk_req_ready && !trk_dir_req_valid && u_dut.u_lookup.budget_ok;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (!ack_entry[entry].lost_owed || ack_entry[entry].in_dir) continue;
      // A parked re-install waits for its wake event, as a tracker does
      if (ack_entry[entry].parked &&
          (!ack_entry[entry].woken || cycle < ack_entry[entry].wake_cycle + 2)) begin
        continue;
      end
      if (port_idle) ack_entry[entry].idle_ports++;
      if (ack_entry[entry].idle_ports > RetryIdleLimit + 1) begin
        fail($sformatf("CompAck entry %0d did not ask for its re-install", entry));
        ack_entry[entry].idle_ports = 0;
      end
    end
  endtask

  // A lost pulse now and then, on a way that exactly one lock names
  task automatic drive_lost();
    int   choice[$];
    int   pick;
    loc_t loc;
    lost_valid <= 1'b0;
    lost       <= '0;
    if (!traffic_on || lost_percent == 0 || $urandom_range(999) >= lost_percent) return;
    for (int index = 0; index < NUM_TRK; index++) begin
      loc = trk_dir_lock[index].loc;
      if (!rec[index].busy || rec[index].atomic || !rec[index].looked_up || rec[index].in_dir ||
          rec[index].parked || rec[index].lost_owed || rec[index].handed ||
          rec[index].stream_entry >= 0 || !loc.valid || loc.in_vic ||
          cycle < rec[index].lock_from + 1 || loc != rec[index].lock_loc) begin
        continue;
      end
      choice.push_back(index);
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      loc = trk_dir_lock[NUM_TRK+entry].loc;
      if (!ack_entry[entry].held || ack_entry[entry].acked || ack_entry[entry].lost_owed ||
          ack_entry[entry].in_dir || !loc.valid || loc.in_vic ||
          cycle < ack_entry[entry].lock_from + 1) begin
        continue;
      end
      choice.push_back(NUM_TRK + entry);
    end
    if (choice.size() == 0) return;
    pick = choice[$urandom_range(choice.size()-1)];
    drive_lost_on(pick);
  endtask

  task automatic drive_lost_on(int pick);
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (index != pick && trk_dir_lock[index].loc.valid && !trk_dir_lock[index].loc.in_vic &&
          trk_dir_lock[index].set == trk_dir_lock[pick].set &&
          trk_dir_lock[index].loc.index == trk_dir_lock[pick].loc.index) begin
        return;
      end
    end
    lost_valid <= 1'b1;
    lost.set   <= trk_dir_lock[pick].set;
    lost.way   <= trk_dir_lock[pick].loc.index[WAY_W-1:0];
  endtask

  // A clear follows every snoop response and the entry of any write, and
  // names the slot's location, line and owner
  task automatic check_clear_request();
    dir_op_t op;
    int      slot;
    slot = trk_dir_req.slot;
    if (!binv[slot].busy || binv[slot].clear_sent) begin
      fail($sformatf("clear of slot %0d, which has nothing to clear", slot));
      return;
    end
    if ((binv[slot].state.fmt != FMT_INV && !binv[slot].snp_done) || binv[slot].buf_held ||
        (binv[slot].dirty && !binv[slot].aw_done)) begin
      fail($sformatf("clear of slot %0d before it completed", slot));
    end
    if (trk_dir_req.line != binv[slot].line || trk_dir_req.loc != binv[slot].loc ||
        trk_dir_req.owner_valid != binv[slot].owner_valid ||
        (binv[slot].owner_valid && trk_dir_req.trk != trk_idx_t'(binv[slot].owner)) ||
        (binv[slot].owner_valid && trk_dir_req.client_ack != binv[slot].owner_ack)) begin
      fail($sformatf("clear fields of slot %0d are wrong", slot));
    end
    binv[slot].clear_sent = 1'b1;
    op.due                = cycle + DirLatency;
    op.trk                = trk_dir_req.trk;
    op.opcode             = trk_dir_req.opcode;
    op.src_id             = trk_dir_req.src_id;
    op.line               = trk_dir_req.line;
    op.clear              = 1'b1;
    op.slot               = slot;
    dir_pipe.push_back(op);
  endtask

  // A slot has finished once its snoop is over and its line is given up
  function automatic void mark_slot_ready(int slot);
    if (binv[slot].ready_cycle < 0) binv[slot].ready_cycle = cycle;
  endfunction

  // The wake is registered, so a woken tracker asks for the port two cycles
  // after the freeing response. It must then take a free port, and it can lose
  // it only to the other replays and woken successors.
  task automatic check_wakes();
    bit port_idle;
    bit port_taken;
    port_idle  = dir_trk_req_ready && !trk_dir_req_valid && u_dut.u_lookup.budget_ok;
    port_taken = dir_trk_req_ready && trk_dir_req_valid;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rec[index].busy || !rec[index].parked || !rec[index].woken ||
          rec[index].in_dir || cycle < rec[index].wake_cycle + 2) begin
        continue;
      end
      if (port_idle) rec[index].idle_ports++;
      if (port_taken) rec[index].lost_ports++;
      if (rec[index].idle_ports > RetryIdleLimit || rec[index].lost_ports > NUM_TRK) begin
        fail($sformatf(
             "tracker %0d (park kind %0d) not retried after its wake event of cycle %0d",
             index,
             rec[index].park_kind,
             rec[index].wake_cycle
             ));
        rec[index].idle_ports = 0;
        rec[index].lost_ports = 0;
      end
    end
  endtask

  // Request fields are checked when the response is made, because an
  // allocation of this cycle is recorded after the port. The stand-in
  // directory answers WAIT while a slot holds the line, lets a tracker use
  // the location kept for it, and otherwise parks now and then: with a new
  // slot, or without one when a wake event is still to come.
  task automatic drive_dir_response();
    dir_op_t         op;
    dir_trk_rsp_t    response;
    dir_binv_start_t start;
    int              index;
    int              slot;
    int              pool;
    line_t           line;
    bit              slot_path;
    bit              force_owner;
    bit              force_retry;
    dir_trk_rsp_valid    <= 1'b0;
    dir_trk_rsp          <= '0;
    dir_binv_start_valid <= 1'b0;
    dir_binv_start       <= '0;
    if (dir_pipe.size() == 0 || dir_pipe[0].due != cycle + 1) return;
    op = dir_pipe.pop_front();
    if (op.clear) begin
      drive_cleared(op);
      return;
    end
    if (op.reinstall && op.client_ack) begin
      drive_entry_reinstall(op);
      return;
    end
    index = op.trk;
    if (!op.reinstall && (op.opcode != rec[index].op || op.src_id != rec[index].src ||
                          op.line != slot_line[rec[index].slot])) begin
      fail($sformatf("lookup fields of tracker %0d are wrong", index));
    end
    force_owner       = op.reinstall && (forced_result == ForceParkOwner);
    force_retry       = op.reinstall && (forced_result == ForceParkRetry);
    rec[index].in_dir = 1'b0;
    response          = '0;
    response.trk      = op.trk;
    slot              = busy_slot_of(op.line);
    if (op.reinstall && forced_result == ForceWait && binv[forced_slot].busy) slot = forced_slot;
    if (op.reinstall && forced_result == ForceWaitCleared && !binv[forced_slot].busy &&
        binv[forced_slot].cleared_cycle >= rec[index].accept_cycle) begin
      slot = forced_slot;
    end
    if (op.reinstall) forced_result = ForceNone;

    if (slot >= 0) begin
      response.result         = DIR_RES_WAIT;
      response.slot           = binv_idx_t'(slot);
      rec[index].parked       = 1'b1;
      rec[index].park_kind    = ParkWait;
      rec[index].wait_slot    = slot;
      rec[index].wake_allowed = (binv[slot].cleared_cycle >= rec[index].accept_cycle);
      rec[index].woken        = 1'b0;
      cov_wait++;
    end else if (!rec[index].reserved && (($urandom_range(
            99
        ) < park_percent) || force_owner || force_retry)) begin
      slot = pick_free_slot();
      pool = pick_victim(line);
      slot_path = ($urandom_range(2) != 0) || (forced_victim >= 0) || slot_first || force_owner;
      if (slot >= 0 && pool != -2 && slot_path && !force_retry_park && !force_retry) begin
        // A back-invalidation for this tracker, started in the same cycle
        start.slot       = binv_idx_t'(slot);
        start.in_place   = $urandom_range(1);
        start.loc.valid  = 1'b1;
        start.loc.in_vic = !start.in_place;
        start.loc.index  = $urandom_range(start.in_place ? NUM_WAYS - 1 : NUM_VIC - 1);
        start.line       = line;
        start.state      = make_prior($urandom_range(1, PriorKinds - 1), node_id_t'(NUM_CORES));
        if (owners_only) start.state = make_prior(PriorExOther, node_id_t'(NUM_CORES));
        start.owner_valid = 1'b1;
        start.owner       = trk_idx_t'(index);
        dir_binv_start_valid <= 1'b1;
        dir_binv_start       <= start;
        binv[slot] = '{
            default: 0,
            cleared_cycle: binv[slot].cleared_cycle,
            ready_cycle: -1,
            pool: pool,
            state: start.state,
            loc: start.loc,
            line: line
        };
        binv[slot].busy = 1'b1;
        binv[slot].owner_valid = 1'b1;
        binv[slot].owner = index;
        binv[slot].start_cycle = cycle + 1;
        if (pool >= 0) begin
          hold_start[pool].push_back(cycle + 1);
          hold_end[pool].push_back(Never);
          hold_slot[pool].push_back(slot);
          if (chain[pool].size() != 0) cov_side_slot++;
        end
        response.result      = DIR_RES_PARK;
        response.slot        = binv_idx_t'(slot);
        response.binv_owner  = 1'b1;
        rec[index].parked    = 1'b1;
        rec[index].park_kind = ParkOwner;
        rec[index].woken     = 1'b0;
        cov_park_owner++;
      end else if (wake_coming(index) || force_retry_park || force_retry) begin
        response.result      = DIR_RES_PARK;
        rec[index].parked    = 1'b1;
        rec[index].park_kind = ParkRetry;
        if (rec[index].wake_allowed) cov_early_wake++;
        if (rec[index].woken) rec[index].wake_cycle = cycle + 1;
        cov_park_retry++;
      end
      if (response.result == DIR_RES_PARK) cov_park++;
    end
    if (op.reinstall && rec[index].parked) begin
      case (rec[index].park_kind)
        ParkOwner: cov_reinstall_owner++;
        ParkWait:  cov_reinstall_wait++;
        default:   cov_reinstall_park++;
      endcase
    end

    // A re-install is written where a miss would go, and moves the lock there
    if (!rec[index].parked && op.reinstall) begin
      if (rec[index].reserved) begin
        rec[index].loc = rec[index].lock_loc;
      end else begin
        rec[index].loc.valid  = 1'b1;
        rec[index].loc.in_vic = $urandom_range(1);
        rec[index].loc.index  = $urandom_range(NUM_WAYS - 1);
      end
      rec[index].lock_prev = rec[index].lock_loc;
      rec[index].lock_loc  = rec[index].loc;
      rec[index].lock_from = cycle + 2;
      rec[index].reserved  = 1'b0;
      rec[index].lost_owed = 1'b0;
      response.result      = DIR_RES_DONE;
      response.loc         = rec[index].loc;
      response.flow.next   = rec[index].flow.next;
      cov_reinstall_done++;
    end else if (!rec[index].parked) begin
      rec[index].looked_up = 1'b1;
      rec[index].prior = make_prior(rec[index].prior_kind, rec[index].src);
      rec[index].flow = expected_flow(rec[index].op, rec[index].prior, rec[index].src);
      if (rec[index].reserved) begin
        rec[index].loc = rec[index].lock_loc;
      end else begin
        // The directed tests that set ways_only wait for a lock, so every
        // lookup of theirs allocates. The draw is still made, to keep the
        // random sequence of the other tests.
        rec[index].loc.valid  = ($urandom_range(7) != 0) || ways_only;
        rec[index].loc.in_vic = $urandom_range(1) && !ways_only;
        rec[index].loc.index  = $urandom_range(NUM_WAYS - 1);
      end
      // Reads allocate while the table is on, so that every entry holds a lock
      if (table_on && rec[index].flow.wait_comp_ack) rec[index].loc.valid = 1'b1;

      // I/O writes and atomics leave the line INV, and so do some other updates
      if (!rec[index].loc.valid || rec[index].atomic ||
          rec[index].op inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL}) begin
        rec[index].loc = '0;
      end
      if (table_on) begin
        rec[index].flow.next = rec[index].loc.valid ?
            make_prior($urandom_range(1, PriorKinds - 1), rec[index].src) : '0;
      end
      rec[index].done_cycle = cycle + 1;
      rec[index].lock_prev = rec[index].lock_loc;
      rec[index].lock_loc = rec[index].loc;
      rec[index].lock_from = cycle + 2;
      rec[index].reserved = 1'b0;
      rec[index].has_snoop = (rec[index].flow.snp_tgt != TGT_NONE);
      rec[index].to_buffer = read_to_buffer(rec[index].flow) || rec[index].atomic;
      rec[index].needs_buf  = rec[index].flow.snp_owner_data || rec[index].flow.data_from_req ||
          rec[index].to_buffer;
      if (rec[index].atomic && (rec[index].prior_kind == PriorShListed ||
                                rec[index].prior_kind == PriorExOwn)) begin
        cov_atomic_requester_snooped++;
      end
      response.result = DIR_RES_DONE;
      response.hit = (rec[index].prior.fmt != FMT_INV);
      response.loc = rec[index].loc;
      response.prior = rec[index].prior;
      response.flow = rec[index].flow;
      cov_flow[rec[index].op][rec[index].prior_kind]++;

      // A line left INV after a hit frees its location, which wakes parked trackers
      if (response.hit && !response.loc.valid) note_wake(cycle + 1);
    end
    dir_trk_rsp_valid <= 1'b1;
    dir_trk_rsp       <= response;
  endtask

  // An entry sends its re-install again at once after PARK or WAIT
  // A back-invalidation for a CompAck entry's re-install, started with the
  // PARK answer, on a line away from the tracker pool
  function automatic bit entry_slot_start(int entry, ref dir_trk_rsp_t response);
    dir_binv_start_t start;
    int              slot;
    line_t           line;
    slot = pick_free_slot();
    if (slot < 0) return 1'b0;
    line = '0;
    for (int attempt = 0; attempt < VictimLines; attempt++) begin
      line = victim_line[$urandom_range(VictimLines-1)];
      if (busy_slot_of(line) < 0) break;
    end
    if (busy_slot_of(line) >= 0) return 1'b0;
    start             = '0;
    start.slot        = binv_idx_t'(slot);
    start.in_place    = 1'b1;
    start.loc.valid   = 1'b1;
    start.loc.in_vic  = 1'b0;
    start.loc.index   = $urandom_range(NUM_WAYS - 1);
    start.line        = line;
    start.state       = make_prior(PriorExOther, node_id_t'(NUM_CORES));
    start.owner_valid = 1'b1;
    start.owner       = trk_idx_t'(entry);
    start.owner_ack   = 1'b1;
    dir_binv_start_valid <= 1'b1;
    dir_binv_start       <= start;
    binv[slot] = '{
        default: 0,
        cleared_cycle: binv[slot].cleared_cycle,
        ready_cycle: -1,
        pool: -1,
        state: start.state,
        loc: start.loc,
        line: line
    };
    binv[slot].busy = 1'b1;
    binv[slot].owner_valid = 1'b1;
    binv[slot].owner_ack = 1'b1;
    binv[slot].owner = entry;
    binv[slot].start_cycle = cycle + 1;
    response.result = DIR_RES_PARK;
    response.slot = binv_idx_t'(slot);
    response.binv_owner = 1'b1;
    ack_entry[entry].parked = 1'b1;
    ack_entry[entry].park_kind = ParkOwner;
    ack_entry[entry].woken = 1'b0;
    cov_entry_owner_start++;
    return 1'b1;
  endfunction

  task automatic drive_entry_reinstall(dir_op_t op);
    dir_trk_rsp_t response;
    int           entry;
    entry                   = op.trk[ACK_W-1:0];
    ack_entry[entry].in_dir = 1'b0;
    response                = '0;
    response.trk            = op.trk;
    response.client_ack     = 1'b1;
    if ((forced_result == ForceWait && binv[forced_slot].busy) ||
        (forced_result == ForceWaitCleared && !binv[forced_slot].busy &&
         binv[forced_slot].cleared_cycle >= ack_entry[entry].accept_cycle)) begin
      response.result = DIR_RES_WAIT;
      response.slot = binv_idx_t'(forced_slot);
      ack_entry[entry].parked = 1'b1;
      ack_entry[entry].park_kind = ParkWait;
      ack_entry[entry].wait_slot = forced_slot;
      ack_entry[entry].wake_allowed  = (binv[forced_slot].cleared_cycle >=
                                        ack_entry[entry].accept_cycle);
      ack_entry[entry].woken = 1'b0;
      cov_reinstall_wait++;
      cov_entry_wait++;
    end else if (forced_result == ForceParkOwner && entry_slot_start(entry, response)) begin
      cov_reinstall_owner++;
    end else if (forced_result == ForceParkRetry) begin
      response.result            = DIR_RES_PARK;
      ack_entry[entry].parked    = 1'b1;
      ack_entry[entry].park_kind = ParkRetry;
      if (ack_entry[entry].woken) ack_entry[entry].wake_cycle = cycle + 1;
      cov_reinstall_park++;
      cov_entry_park++;
    end else begin
      response.result               = DIR_RES_DONE;
      response.loc.valid            = 1'b1;
      response.loc.in_vic           = $urandom_range(1);
      response.loc.index            = $urandom_range(NUM_WAYS - 1);
      response.flow.next            = ack_entry[entry].state;
      ack_entry[entry].lock_prev    = ack_entry[entry].loc;
      ack_entry[entry].loc          = response.loc;
      ack_entry[entry].lock_from    = cycle + 2;
      ack_entry[entry].lost_owed    = 1'b0;
      ack_entry[entry].settle_cycle = cycle + 2;
      cov_reinstall_done++;
    end
    forced_result = ForceNone;
    ack_entry[entry].idle_ports = 0;
    dir_trk_rsp_valid <= 1'b1;
    dir_trk_rsp       <= response;
  endtask

  // CLEARED: the slot frees, the owner holds the location and replays, and
  // the first request waiting behind the slot is woken
  task automatic drive_cleared(dir_op_t op);
    dir_trk_rsp_t response;
    int           slot;
    int           owner;
    slot                 = op.slot;
    response             = '0;
    response.trk         = op.trk;
    response.result      = DIR_RES_CLEARED;
    response.slot        = binv_idx_t'(slot);
    response.loc         = binv[slot].loc;
    response.owner_valid = binv[slot].owner_valid;
    response.client_ack  = binv[slot].owner_valid && binv[slot].owner_ack;
    dir_trk_rsp_valid <= 1'b1;
    dir_trk_rsp       <= response;
    owner = binv[slot].owner;
    if (binv[slot].owner_valid && binv[slot].owner_ack) begin
      // A CompAck entry's re-install owns the slot: the entry locks the kept
      // location from the next cycle and sends its re-install again at once
      if (!ack_entry[owner].held || ack_entry[owner].park_kind != ParkOwner) begin
        fail($sformatf("owner entry %0d of slot %0d is not waiting for it", owner, slot));
      end
      ack_entry[owner].lock_prev    = ack_entry[owner].loc;
      ack_entry[owner].loc          = binv[slot].loc;
      ack_entry[owner].lock_from    = cycle + 2;
      ack_entry[owner].wake_allowed = 1'b1;
      ack_entry[owner].woken        = 1'b1;
      ack_entry[owner].wake_cycle   = cycle + 1;
      ack_entry[owner].idle_ports   = 0;
      cov_entry_owner_cleared++;
    end else if (binv[slot].owner_valid) begin
      if (!rec[owner].busy || rec[owner].park_kind != ParkOwner) begin
        fail($sformatf("owner %0d of slot %0d is not waiting for it", owner, slot));
      end
      rec[owner].reserved     = 1'b1;
      rec[owner].lock_prev    = rec[owner].lock_loc;
      rec[owner].lock_loc     = binv[slot].loc;
      rec[owner].lock_from    = cycle + 2;
      rec[owner].wake_allowed = 1'b1;
      rec[owner].woken        = 1'b1;
      rec[owner].wake_cycle   = cycle + 1;
      rec[owner].idle_ports   = 0;
      rec[owner].lost_ports   = 0;
    end
  endtask

  // Effects of a CLEARED response seen in the cycle that ends here
  task automatic observe_cleared();
    int slot;
    int pool;
    if (!(dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_CLEARED)) return;
    slot                     = dir_trk_rsp.slot;
    pool                     = binv[slot].pool;
    binv[slot].busy          = 1'b0;
    binv[slot].cleared_cycle = cycle;
    cov_binv_done++;
    if (pool >= 0) begin
      for (int position = 0; position < hold_slot[pool].size(); position++) begin
        if (hold_slot[pool][position] == slot && hold_end[pool][position] == Never) begin
          hold_end[pool][position] = cycle;
        end
      end
    end
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rec[index].busy) continue;
      if (rec[index].behind_slot == slot) rec[index].behind_slot = -1;
      if (rec[index].park_kind == ParkWait && rec[index].wait_slot == slot &&
          !rec[index].woken) begin
        rec[index].wake_allowed = 1'b1;
        rec[index].woken        = 1'b1;
        rec[index].wake_cycle   = cycle;
        rec[index].idle_ports   = 0;
        rec[index].lost_ports   = 0;
      end
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (ack_entry[entry].held && ack_entry[entry].park_kind == ParkWait &&
          ack_entry[entry].wait_slot == slot && !ack_entry[entry].woken) begin
        ack_entry[entry].wake_allowed = 1'b1;
        ack_entry[entry].woken        = 1'b1;
        ack_entry[entry].wake_cycle   = cycle;
        ack_entry[entry].idle_ports   = 0;
      end
    end
    note_wake(cycle);
  endtask

  // A direct read leaves in the D3 cycle
  task automatic check_fast_read();
    int index;
    if (!dir_trk_rsp_valid || dir_trk_rsp.result != DIR_RES_DONE) return;
    index = dir_trk_rsp.trk;
    if (dir_trk_rsp.flow.mem_read == MRD_DIRECT && !rec[index].to_buffer) begin
      if (!trk_axi_ar_valid || trk_axi_ar.trk != dir_trk_rsp.trk) begin
        fail($sformatf("no read request in D3 for tracker %0d", index));
      end
    end
  endtask

  // ==========================================================================
  // Snoop engine
  // ==========================================================================

  task automatic check_snoop_job();
    int         index;
    done_item_t item;
    int         roll;
    if (!(trk_snp_job_valid && snp_trk_job_ready)) return;
    if (agent_is_binv(trk_snp_job.agent)) begin
      check_slot_job();
      return;
    end
    index = agent_trk(trk_snp_job.agent);
    if (!rec[index].busy || !rec[index].looked_up || !rec[index].has_snoop) begin
      fail($sformatf("snoop job of tracker %0d that needs none", index));
      return;
    end
    if (rec[index].job_sent) fail($sformatf("second snoop job of tracker %0d", index));
    if (jobs_active >= NUM_SNP_JOBS) fail("snoop job sent with no free job slot");
    if (rec[index].flow.snp_owner_data && !(rec[index].atomic ? rec[index].old_held :
                                                                rec[index].buf_held)) begin
      fail($sformatf("snoop of tracker %0d may return data but no line is reserved", index));
    end
    if (trk_snp_job.snp_op != rec[index].flow.snp_op ||
        trk_snp_job.snp_tgt != rec[index].flow.snp_tgt || trk_snp_job.prior != rec[index].prior ||
        trk_snp_job.req_id != rec[index].src || trk_snp_job.req_txn != rec[index].txn ||
        trk_snp_job.line != slot_line[rec[index].slot]) begin
      fail($sformatf("snoop job fields of tracker %0d are wrong", index));
    end
    rec[index].job_sent = 1'b1;
    jobs_active++;

    // Outcome of the snoop
    item.agent = trk_snp_job.agent;
    item.fwded = 1'b0;
    item.data  = 1'b0;
    item.dirty = 1'b0;
    item.due   = delay() + 2;
    roll       = $urandom_range(99);
    case (rec[index].flow.snp_op)
      SNP_SHARED_FWD, SNP_UNIQUE_FWD: begin
        if (roll < 70) begin
          item.fwded = 1'b1;
          item.data  = rec[index].flow.snp_owner_data && ($urandom_range(1) == 1);
          item.dirty = item.data;
          if (item.data) cov_fwd_dirty++;
        end else if (roll < 85 || !rec[index].flow.snp_owner_data) begin
          cov_fwd_owner_gone++;
        end else begin
          item.data  = 1'b1;
          item.dirty = $urandom_range(1);
          cov_data_to_home++;
        end
        // The forwarded CompData may reach the requester long before the
        // snoop response reaches home
        if (item.fwded) begin
          rec[index].delivered = 1'b1;
          queue_ack(index);
        end
      end
      SNP_ONCE, SNP_UNIQUE: begin
        item.data = (roll < 70);
        if (rec[index].atomic && owner_data_mode != 0) item.data = (owner_data_mode == 1);
        item.dirty = item.data && ($urandom_range(3) == 0);
        if (rec[index].atomic && item.data) cov_atomic_snoop_data++;
      end
      default: ;
    endcase
    if (item.data) begin
      queue_event(index, DEV_SNOOP_DATA, ST_I, item.dirty, item.fwded, ($urandom_range(19
                  ) == 0) ? ERR_DERR : ERR_OK, delay());
    end
    done_queue.push_back(item);
  endtask

  // SnpUnique to an EX owner after its line is reserved, SnpInvalidate to
  // every holder otherwise
  task automatic check_slot_job();
    int         slot;
    done_item_t item;
    slot = agent_binv(trk_snp_job.agent);
    if (!binv[slot].busy || binv[slot].job_sent || binv[slot].state.fmt == FMT_INV) begin
      fail($sformatf("snoop job of slot %0d that needs none", slot));
      return;
    end
    if (jobs_active >= NUM_SNP_JOBS) fail("snoop job sent with no free job slot");
    if (binv[slot].state.fmt == FMT_EX) begin
      if (!binv[slot].buf_held) fail($sformatf("slot %0d snoops an owner with no line", slot));
      if (trk_snp_job.snp_op != SNP_UNIQUE || trk_snp_job.snp_tgt != TGT_OWNER) begin
        fail($sformatf("slot %0d snoop of an owner is wrong", slot));
      end
    end else if (trk_snp_job.snp_op != SNP_INVALIDATE || trk_snp_job.snp_tgt != TGT_ALL) begin
      fail($sformatf("slot %0d snoop of sharers is wrong", slot));
    end
    if (trk_snp_job.prior != binv[slot].state || trk_snp_job.line != binv[slot].line) begin
      fail($sformatf("snoop job fields of slot %0d are wrong", slot));
    end
    binv[slot].job_sent = 1'b1;
    jobs_active++;
    item.agent = trk_snp_job.agent;
    item.fwded = 1'b0;
    item.data  = (binv[slot].state.fmt == FMT_EX) && ($urandom_range(99) < 60);
    if (item.data) cov_slot_data++;
    item.dirty = item.data && ($urandom_range(1) == 1);
    item.due   = delay() + 2;
    if (item.data) begin
      queue_event(NUM_TRK + slot, DEV_SNOOP_DATA, item.dirty ? ST_UD : ST_UC, item.dirty, 1'b0,
                  ERR_OK, delay());
    end
    done_queue.push_back(item);
  endtask

  // ==========================================================================
  // Data buffer
  // ==========================================================================

  task automatic check_buffer_alloc();
    int index;
    int line;
    int slot;
    if (!(trk_dat_alloc_valid && dat_trk_alloc_ready)) return;
    line = dat_trk_alloc_line;
    if (agent_is_binv(trk_dat_alloc_agent)) begin
      slot = agent_binv(trk_dat_alloc_agent);
      if (!binv[slot].busy || binv[slot].state.fmt != FMT_EX || binv[slot].buf_used ||
          binv[slot].job_sent) begin
        fail($sformatf("buffer line for slot %0d that needs none", slot));
        return;
      end
      if (trk_dat_alloc_kind != buf_kind_t'{write: 1'b0, snoop: 1'b1}) begin
        fail($sformatf("line of slot %0d reserved as %p", slot, trk_dat_alloc_kind));
      end
      if (line_owner[line] != -1) fail($sformatf("line %0d given while not free", line));
      line_owner[line]    = NUM_TRK + slot;
      binv[slot].buf_held = 1'b1;
      binv[slot].buf_used = 1'b1;
      binv[slot].buf_line = line;
      return;
    end
    index = agent_trk(trk_dat_alloc_agent);
    if (rec[index].busy && rec[index].atomic) begin
      check_atomic_alloc(index, line);
      return;
    end
    if (!rec[index].busy || !rec[index].looked_up || !rec[index].needs_buf ||
        rec[index].buf_used) begin
      fail($sformatf("buffer line for tracker %0d that needs none", index));
      return;
    end
    if (trk_dat_alloc_kind.write != rec[index].flow.data_from_req ||
        trk_dat_alloc_kind.snoop != rec[index].flow.snp_owner_data) begin
      fail($sformatf("line of tracker %0d reserved as %p", index, trk_dat_alloc_kind));
    end
    if (line_owner[line] != -1) fail($sformatf("line %0d given while not free", line));
    if (rec[index].flow.snp_owner_data && rec[index].job_sent) begin
      fail($sformatf("tracker %0d reserved its line after its snoop", index));
    end
    if (rec[index].flow.data_from_req && rec[index].rsp1_seen) begin
      fail($sformatf("tracker %0d reserved its line after asking for data", index));
    end
    line_owner[line]    = index;
    rec[index].buf_held = 1'b1;
    rec[index].buf_used = 1'b1;
    rec[index].buf_line = line;
  endtask

  // The old line comes first, before a snoop that may return data, then
  // the operand line
  task automatic check_atomic_alloc(int index, int line);
    if (line_owner[line] != -1) fail($sformatf("line %0d given while not free", line));
    line_owner[line] = index;
    if (!rec[index].looked_up)
      fail($sformatf("atomic tracker %0d reserved before its lookup", index));
    // The operand line alone takes write data, and the old line takes the
    // owner's snoop data where the snoop allows it
    if (!trk_dat_alloc_kind.write) begin
      if (trk_dat_alloc_kind.snoop != rec[index].flow.snp_owner_data) begin
        fail($sformatf("old line of atomic tracker %0d reserved as %p", index, trk_dat_alloc_kind));
      end
      if (rec[index].old_used) fail($sformatf("second old line for atomic tracker %0d", index));
      if (rec[index].flow.snp_owner_data && rec[index].job_sent) begin
        fail($sformatf("atomic tracker %0d reserved its old line after its snoop", index));
      end
      rec[index].old_held = 1'b1;
      rec[index].old_used = 1'b1;
      rec[index].old_line = line;
    end else begin
      if (trk_dat_alloc_kind.snoop) begin
        fail($sformatf("operand line of atomic tracker %0d reserved for snoop data", index));
      end
      if (!rec[index].old_used || rec[index].operand_used) begin
        fail($sformatf("operand line of atomic tracker %0d out of order", index));
      end
      rec[index].operand_held = 1'b1;
      rec[index].operand_used = 1'b1;
      rec[index].operand_line = line;
    end
  endtask

  task automatic check_send();
    int index;
    bit claimed;
    if (!(trk_dat_send_valid && dat_trk_send_ready)) return;
    claimed = dbid_is_ack(trk_dat_send.dbid);
    index   = -1;
    if (claimed) begin
      index = find_by_txn(trk_dat_send.tgt_id, trk_dat_send.txn_id);
    end else begin
      for (int candidate = 0; candidate < NUM_TRK; candidate++) begin
        if (dbid_t'(candidate) == trk_dat_send.dbid) index = candidate;
      end
    end
    if (index >= 0 && rec[index].busy && rec[index].atomic) begin
      check_atomic_send(index, claimed);
      return;
    end
    if (index < 0 || !rec[index].busy || !rec[index].buf_held) begin
      fail("CompData send from a tracker with no line");
      return;
    end
    if (!needs_send(
            index
        ) || !snoop_over(
            index
        ) || !rec[index].data_in || (rec[index].dirty && !rec[index].aw_done)) begin
      fail($sformatf("CompData of tracker %0d sent too early or not needed", index));
    end
    if (trk_dat_send.line != rec[index].buf_line || trk_dat_send.tgt_id != rec[index].src ||
        trk_dat_send.txn_id != rec[index].txn || trk_dat_send.resp != rec[index].flow.grant ||
        trk_dat_send.err != rec[index].data_err || !trk_dat_send.free_line) begin
      fail($sformatf("CompData header of tracker %0d is wrong", index));
    end
    if (claimed) begin
      claim(index, trk_dat_send.dbid, "CompData", cycle);
      if (rec[index].entry >= 0) begin
        hand_over(index, cycle);
        cov_handover_send++;
      end
    end else begin
      note_no_claim(index);
    end
    rec[index].buf_held  = 1'b0;
    rec[index].delivered = 1'b1;
    give_up_line(rec[index].buf_line);
    queue_ack(index);
  endtask

  // The operand line, with the old value in it, is the CompData of an atomic
  task automatic check_atomic_send(int index, bit claimed);
    if (claimed) fail($sformatf("atomic tracker %0d sends with a CompAck DBID", index));
    if (rec[index].op == REQ_ATOMIC_STORE || !rec[index].operand_held || rec[index].final_sent ||
        !rec[index].operand_in ||
        !(rec[index].bresp_done || rec[index].read_err != ERR_OK) || !snoop_over(
            index
        ) || (rec[index].read_err == ERR_OK && !rec[index].amo_done)) begin
      fail($sformatf("CompData of atomic tracker %0d not expected", index));
    end
    if (trk_dat_send.line != rec[index].operand_line || trk_dat_send.tgt_id != rec[index].src ||
        trk_dat_send.txn_id != rec[index].txn || trk_dat_send.resp != ST_I ||
        trk_dat_send.err != final_err(
            index
        ) || !trk_dat_send.free_line) begin
      fail($sformatf("CompData header of atomic tracker %0d is wrong: %p", index, trk_dat_send));
    end
    rec[index].final_sent   = 1'b1;
    rec[index].operand_held = 1'b0;
    give_up_line(rec[index].operand_line);
    cov_atomic[rec[index].op-REQ_ATOMIC_STORE]++;
  endtask

  task automatic check_free();
    int index;
    int line;
    if (!trk_dat_free_valid) return;
    line  = trk_dat_free_line;
    index = line_owner[line];
    if (index < 0) begin
      fail($sformatf("line %0d given up while not reserved", line));
      return;
    end
    if (index >= NUM_TRK) begin
      check_slot_free(index - NUM_TRK, line);
      return;
    end
    if (rec[index].atomic) begin
      check_atomic_free(index, line);
      return;
    end
    if (needs_send(index) && (rec[index].data_in || rec[index].to_buffer)) begin
      fail($sformatf("tracker %0d gave up a line that it must send", index));
    end
    if (rec[index].flow.data_from_req && !rec[index].data_in) begin
      fail($sformatf("tracker %0d gave up its line before the write data", index));
    end
    if (rec[index].dirty && !rec[index].aw_done) begin
      fail($sformatf("tracker %0d gave up dirty data unwritten", index));
    end
    if (rec[index].has_snoop && !rec[index].snp_done) begin
      fail($sformatf("tracker %0d gave up its line before the snoop ended", index));
    end
    rec[index].buf_held = 1'b0;
    give_up_line(line);
  endtask

  // The old line goes once it is written, or unwritten after a failed read.
  // Only AtomicStore gives its operand line up, which it no longer needs
  // once the run is done.
  task automatic check_atomic_free(int index, int line);
    bit aborted;
    aborted = (rec[index].read_err != ERR_OK);
    if (rec[index].old_held && line == rec[index].old_line) begin
      if (!(rec[index].aw_done || (aborted && rec[index].old_in &&
                                   (!rec[index].amo_run || rec[index].amo_done)))) begin
        fail($sformatf("atomic tracker %0d gave up its old line before its write", index));
      end
      rec[index].old_held = 1'b0;
    end else if (rec[index].operand_held && line == rec[index].operand_line) begin
      if (rec[index].op != REQ_ATOMIC_STORE || (rec[index].amo_run && !rec[index].amo_done) ||
          !rec[index].operand_in ||
          !(rec[index].amo_done || aborted)) begin
        fail($sformatf("atomic tracker %0d gave up its operand line too early", index));
      end
      rec[index].operand_held = 1'b0;
    end else begin
      fail($sformatf("atomic tracker %0d gave up line %0d, which it does not hold", index, line));
    end
    give_up_line(line);
  endtask

  task automatic check_slot_free(int slot, int line);
    if (!binv[slot].snp_done) fail($sformatf("slot %0d gave up its line before its snoop", slot));
    if (binv[slot].dirty && !binv[slot].aw_done) begin
      fail($sformatf("slot %0d gave up dirty data unwritten", slot));
    end
    binv[slot].buf_held = 1'b0;
    give_up_line(line);
    mark_slot_ready(slot);
  endtask

  // ==========================================================================
  // Memory master
  // ==========================================================================

  task automatic check_read();
    int         index;
    beat_item_t item;
    bit         allowed;
    if (!(trk_axi_ar_valid && axi_trk_ar_ready)) return;
    index = trk_axi_ar.trk;
    if (!rec[index].busy || !rec[index].looked_up) begin
      fail($sformatf("read for tracker %0d with no flow", index));
      return;
    end
    if (rec[index].atomic) begin
      if (!rec[index].old_held || !snoop_over(
              index
          ) || rec[index].snp_data || rec[index].ar_done) begin
        fail($sformatf("read of atomic tracker %0d not expected", index));
      end
      if (trk_axi_ar.line != slot_line[rec[index].slot]) fail("read line is wrong");
      rec[index].ar_done = 1'b1;
      item.trk = trk_axi_ar.trk;
      item.beat = 0;
      item.due = delay() + 4;
      beat_queue.push_back(item);
      return;
    end
    case (rec[index].flow.mem_read)
      MRD_DIRECT: allowed = !rec[index].to_buffer || rec[index].buf_held;
      MRD_BUFFERED: allowed = rec[index].buf_held;
      MRD_IF_NODATA:
      allowed = rec[index].snp_done && !rec[index].fwded && !rec[index].snp_data &&
          (!rec[index].to_buffer || rec[index].buf_held);
      default: allowed = 1'b0;
    endcase
    if (!allowed || rec[index].ar_done) fail($sformatf("read of tracker %0d not expected", index));
    if (trk_axi_ar.line != slot_line[rec[index].slot]) fail("read line is wrong");
    rec[index].ar_done = 1'b1;
    item.trk = trk_axi_ar.trk;
    item.beat = 0;
    item.due = delay() + 4;
    beat_queue.push_back(item);
  endtask

  task automatic check_write();
    int      index;
    b_item_t item;
    if (!(trk_axi_aw_valid && axi_trk_aw_ready)) return;
    if (agent_is_binv(trk_axi_aw.agent)) begin
      check_slot_write();
      return;
    end
    index = agent_trk(trk_axi_aw.agent);
    if (rec[index].busy && rec[index].atomic) begin
      check_atomic_write(index);
      return;
    end
    if (!rec[index].busy || !rec[index].buf_held || !rec[index].data_in || !rec[index].dirty ||
        rec[index].aw_done || !snoop_over(
            index
        )) begin
      fail($sformatf("memory write of tracker %0d not expected", index));
      return;
    end
    if (trk_axi_aw.line != slot_line[rec[index].slot] ||
        trk_axi_aw.buf_line != rec[index].buf_line ||
        trk_axi_aw.want_bresp != (rec[index].flow.first_rsp == RSP1_DBID)) begin
      fail($sformatf("memory write fields of tracker %0d are wrong", index));
    end
    rec[index].aw_done = 1'b1;
    line_pending[rec[index].buf_line]++;
    if (trk_axi_aw.want_bresp) begin
      item.agent = trk_axi_aw.agent;
      item.err   = ($urandom_range(9) == 0) ? ERR_DERR : ERR_OK;
      item.due   = delay() + 4;
      b_queue.push_back(item);
    end
  endtask

  // The old line, with the new value in it, is written after the run
  task automatic check_atomic_write(int index);
    b_item_t item;
    if (!rec[index].amo_done || rec[index].aw_done || rec[index].read_err != ERR_OK ||
        !rec[index].old_held) begin
      fail($sformatf("memory write of atomic tracker %0d not expected", index));
    end
    if (trk_axi_aw.line != slot_line[rec[index].slot] ||
        trk_axi_aw.buf_line != rec[index].old_line || !trk_axi_aw.want_bresp) begin
      fail($sformatf("memory write fields of atomic tracker %0d are wrong", index));
    end
    rec[index].aw_done = 1'b1;
    line_pending[rec[index].old_line]++;
    item.agent = trk_axi_aw.agent;
    item.err   = ($urandom_range(9) == 0) ? ERR_DERR : ERR_OK;
    if (forced_write_err != ERR_OK) item.err = forced_write_err;
    forced_write_err = ERR_OK;
    if (item.err != ERR_OK) cov_atomic_write_err++;
    item.due = delay() + 4;
    b_queue.push_back(item);
  endtask

  // Dirty snoop data of a slot goes to memory with no BRESP wanted
  task automatic check_slot_write();
    int slot;
    slot = agent_binv(trk_axi_aw.agent);
    if (!binv[slot].busy || !binv[slot].buf_held || !binv[slot].data_in || !binv[slot].dirty ||
        binv[slot].aw_done || !binv[slot].snp_done) begin
      fail($sformatf("memory write of slot %0d not expected", slot));
      return;
    end
    if (trk_axi_aw.line != binv[slot].line || trk_axi_aw.buf_line != binv[slot].buf_line ||
        trk_axi_aw.want_bresp) begin
      fail($sformatf("memory write fields of slot %0d are wrong", slot));
    end
    binv[slot].aw_done = 1'b1;
    line_pending[binv[slot].buf_line]++;
    cov_binv_dirty++;
  endtask

  // R beats: a streamed beat carries the CompData header, a buffered beat
  // names the reserved line
  task automatic check_beat();
    int        index;
    resp_err_e err;
    if (!ar_beat_now) return;
    index = ar_beat_trk;
    if (rec[index].atomic) begin
      if (!trk_dat_rhdr.to_buffer || trk_dat_rhdr.line != rec[index].old_line) begin
        fail($sformatf("R beat of atomic tracker %0d does not go to its old line", index));
      end
      if (ar_beat_number == 1) begin
        err = ($urandom_range(9) == 0) ? (($urandom_range(1) == 0) ? ERR_DERR : ERR_NDERR) : ERR_OK;
        if (forced_read_err != ERR_OK) err = forced_read_err;
        forced_read_err = ERR_OK;
        if (err != ERR_OK) cov_atomic_read_err++;
        cov_atomic_read++;
        queue_event(index, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, err, cycle + 1);
      end
      return;
    end
    if (table_on && !rec[index].to_buffer) check_stream_dbid(index);
    if (trk_dat_rhdr.to_buffer != rec[index].to_buffer) begin
      fail($sformatf("R beat of tracker %0d: to_buffer %b", index, trk_dat_rhdr.to_buffer));
    end else if (rec[index].to_buffer) begin
      if (trk_dat_rhdr.line != rec[index].buf_line) fail("R beat names the wrong line");
    end else if (trk_dat_rhdr.tgt_id != rec[index].src || trk_dat_rhdr.txn_id != rec[index].txn ||
                 trk_dat_rhdr.resp != rec[index].flow.grant) begin
      fail($sformatf("streamed CompData header of tracker %0d is wrong", index));
    end
    if (ar_beat_number == 1) begin
      if (rec[index].to_buffer) begin
        queue_event(index, DEV_MEM_DATA, ST_I, 1'b0, 1'b0, ($urandom_range(19
                    ) == 0) ? ERR_DERR : ERR_OK, cycle + 1);
      end else begin
        rec[index].delivered = 1'b1;
        queue_ack(index);
      end
    end
  endtask

  // A streamed read claims its entry at the first beat and hands over at
  // the last, and both beats carry the same DBID
  task automatic check_stream_dbid(int index);
    dbid_t expected;
    if (ar_beat_number == 0) begin
      if (dbid_is_ack(stream_dbid)) begin
        if (rec[index].buf_held) fail($sformatf("tracker %0d hands over holding a line", index));
        claim(index, stream_dbid, "streamed CompData", cycle);
        rec[index].stream_entry = rec[index].entry;
      end else if (stream_dbid != dbid_t'(index)) begin
        fail($sformatf("first streamed beat of tracker %0d carries DBID %0d", index, stream_dbid));
      end else begin
        note_no_claim(index);
      end
      return;
    end
    expected = (rec[index].stream_entry >= 0) ? ack_dbid(ack_idx_t'(rec[index].stream_entry)) :
        dbid_t'(index);
    if (stream_dbid != expected) begin
      fail($sformatf(
           "last streamed beat of tracker %0d carries DBID %0d, expected %0d",
           index,
           stream_dbid,
           expected
           ));
    end
    if (rec[index].stream_entry >= 0) begin
      hand_over(index, cycle);
      cov_handover_stream++;
      // A loss between the beats moves to the entry at the hand-over
      if (rec[index].lost_owed) begin
        ack_entry[rec[index].entry].lost_owed  = 1'b1;
        ack_entry[rec[index].entry].idle_ports = 0;
        rec[index].lost_owed                   = 1'b0;
        cov_stream_loss_carried++;
      end
    end
  endtask

  // ==========================================================================
  // RSP out
  // ==========================================================================

  // A flit is checked in its first cycle on RSP out, because the tracker
  // counts it as sent once it is in the output register. The requester
  // reacts only when the flit is taken.
  task automatic check_rsp_out();
    int        index;
    rsp_op_e   opcode;
    cstate_e   resp;
    resp_err_e err;
    bit        first;
    bit        claimed;
    first           = rsp_out_valid && rsp_out_taken_q;
    rsp_out_taken_q = !rsp_out_valid || rsp_out_ready;
    if (rsp_out_valid && rsp_out_ready && rsp_reaction >= 0) begin
      react_to_rsp(rsp_reaction, rsp_out_flit.opcode);
      rsp_reaction = -1;
    end
    if (!first) return;
    rsp_reaction = -1;
    if (rsp_out_flit.src_id != HomeId) fail("RSP out source is not the home node");
    if (intake_queue.size() != 0 && rsp_out_flit.tgt_id == intake_queue[0].tgt_id &&
        rsp_out_flit.txn_id == intake_queue[0].txn_id &&
        rsp_out_flit.opcode == intake_queue[0].opcode && rsp_out_flit.err == intake_queue[0].err &&
        rsp_out_flit.txn_id >= 8'hc0) begin
      void'(intake_queue.pop_front());
      return;
    end
    claimed = dbid_is_ack(rsp_out_flit.dbid);
    index   = claimed ? find_by_txn(rsp_out_flit.tgt_id, rsp_out_flit.txn_id) : rsp_out_flit.dbid;
    if (index < 0 || index >= NUM_TRK || !rec[index].busy) begin
      fail($sformatf(
           "RSP out %s with DBID %0d for no tracker", rsp_out_flit.opcode.name(), rsp_out_flit.dbid
           ));
      return;
    end
    resp = ST_I;
    err  = ERR_OK;
    if (rec[index].atomic) begin
      if (claimed) fail($sformatf("atomic tracker %0d answers with a CompAck DBID", index));
      if (!rec[index].rsp1_seen) begin
        opcode = RSP_DBID;
        if (!rec[index].old_held || !rec[index].operand_held) begin
          fail($sformatf("DBIDResp of atomic tracker %0d before both lines are held", index));
        end
        rec[index].rsp1_seen = 1'b1;
        rsp_reaction = index;
      end else begin
        opcode = RSP_COMP;
        err    = final_err(index);
        if (rec[index].op != REQ_ATOMIC_STORE || rec[index].final_sent || !rec[index].operand_in ||
            !(rec[index].bresp_done || rec[index].read_err != ERR_OK) || !snoop_over(
                index
            )) begin
          fail($sformatf("Comp of atomic tracker %0d not expected", index));
        end
        rec[index].final_sent = 1'b1;
        cov_atomic[rec[index].op-REQ_ATOMIC_STORE]++;
      end
    end else if (!rec[index].looked_up) begin
      fail($sformatf("RSP out for tracker %0d before its lookup", index));
      return;
    end else if (rec[index].flow.first_rsp == RSP1_DBID && rec[index].rsp1_seen) begin
      opcode = RSP_COMP;
      err    = rec[index].bresp_err;
      if (!rec[index].bresp_done || rec[index].comp2_seen || !snoop_over(index)) begin
        fail($sformatf("Comp of write tracker %0d not expected", index));
      end
      rec[index].comp2_seen = 1'b1;
    end else begin
      case (rec[index].flow.first_rsp)
        RSP1_COMP: begin
          opcode = RSP_COMP;
          resp   = rec[index].flow.grant;
          if (!snoop_over(index)) fail($sformatf("Comp of tracker %0d before its snoops", index));
        end
        RSP1_COMP_DBID: opcode = RSP_COMP_DBID;
        RSP1_DBID:      opcode = RSP_DBID;
        default: begin
          fail($sformatf("RSP out for tracker %0d whose flow has none", index));
          return;
        end
      endcase
      if ((opcode != RSP_COMP) && !rec[index].buf_held) begin
        fail($sformatf("tracker %0d asked for data with no line", index));
      end
      if (rec[index].rsp1_seen) fail($sformatf("second response of tracker %0d", index));
      rec[index].rsp1_seen = 1'b1;
      rsp_reaction = index;

      // A Comp hands over in the cycle it is loaded, the one before it shows
      if (claimed && rec[index].flow.first_rsp != RSP1_COMP) begin
        fail($sformatf("%s of tracker %0d carries a CompAck DBID", opcode.name(), index));
      end else if (claimed) begin
        if (rec[index].buf_held) fail($sformatf("tracker %0d hands over holding a line", index));
        claim(index, rsp_out_flit.dbid, "Comp", cycle - 1);
        if (rec[index].entry >= 0) begin
          hand_over(index, cycle - 1);
          rec[index].slack = 1'b1;
          rsp_reaction     = AckMark + rec[index].entry;
          cov_handover_comp++;
        end
      end else if (opcode == RSP_COMP) begin
        note_no_claim(index);
      end
    end
    if (rsp_out_flit.opcode != opcode || rsp_out_flit.tgt_id != rec[index].src ||
        rsp_out_flit.txn_id != rec[index].txn || rsp_out_flit.resp != resp ||
        rsp_out_flit.err != err || rsp_out_flit.pass_dirty) begin
      fail($sformatf("RSP out of tracker %0d: %p, expected %s", index, rsp_out_flit, opcode.name()
           ));
    end
    if (rsp_out_ready && rsp_reaction >= 0) begin
      react_to_rsp(rsp_reaction, rsp_out_flit.opcode);
      rsp_reaction = -1;
    end
  endtask

  // The requester answers a Comp with CompAck and a DBID with its data
  function automatic void react_to_rsp(int index, rsp_op_e opcode);
    if (index >= AckMark) begin
      queue_entry_ack(index - AckMark, rsp_out_flit.txn_id);
      return;
    end

    // An Evict may complete, and its tracker be taken again, before its
    // Comp leaves
    if (rec[index].src != rsp_out_flit.tgt_id || rec[index].txn != rsp_out_flit.txn_id) return;
    if (rec[index].atomic) begin
      queue_event(index, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK, delay());
      return;
    end
    if (opcode == RSP_COMP) begin
      queue_ack(index);
      return;
    end
    rec[index].wdata_queued = 1'b1;
    if (rec[index].op == REQ_WRITE_BACK_FULL) begin
      rec[index].dirty = ($urandom_range(4) != 0);
      if (rec[index].dirty) cov_wb_dirty++;
      else cov_wb_clean++;
      queue_event(index, DEV_WRITE_DATA, rec[index].dirty ? (($urandom_range(1
                  ) == 0) ? ST_UD : ST_SD) : (($urandom_range(1) == 0) ? ST_I : ST_SC), 1'b0, 1'b0,
                  ERR_OK, delay());
    end else begin
      rec[index].dirty = 1'b1;
      queue_event(index, DEV_WRITE_DATA, ST_I, 1'b0, 1'b0, ERR_OK, delay());
    end
  endfunction

  task automatic check_unexpected();
    if (trk_csr_unexp_valid) begin
      if (!expect_unexp) fail("unexpected-flit log with nothing unexpected");
      else if (trk_csr_unexp != expected_unexp) fail("unexpected-flit log fields are wrong");
      else cov_unexp++;
    end else if (expect_unexp) begin
      fail("unexpected flit not logged");
    end
    expect_unexp   = unexp_driven;
    expected_unexp = unexp_driven_log;
    unexp_driven   = 1'b0;
  endtask

  // ==========================================================================
  // Inputs of the next cycle
  // ==========================================================================

  // Snoop completions of a slot on the held victim line, and of the held
  // tracker, wait until released
  function automatic bit snoop_held(agent_t agent);
    if (agent_is_binv(agent))
      return held_victim >= 0 && binv[agent_binv(agent)].pool == held_victim;
    return held_tracker >= 0 && int'(agent_trk(agent)) == held_tracker;
  endfunction

  task automatic drive_snoop();
    int chosen;
    snp_trk_job_ready  <= ($urandom_range(99) < ready_percent);
    snp_trk_free_jobs  <= (SNP_JOB_W + 1)'(NUM_SNP_JOBS - jobs_active);
    snp_trk_done_valid <= 1'b0;
    chosen = -1;
    for (int position = 0; position < done_queue.size(); position++) begin
      if (done_queue[position].due <= cycle && !snoop_held(
              done_queue[position].agent
          ) && (!done_queue[position].data || data_sent(
              done_queue[position].agent
          ))) begin
        chosen = position;
        break;
      end
    end
    if (chosen >= 0) begin
      done_item_t item;
      int         index;
      item = done_queue[chosen];
      done_queue.delete(chosen);
      snp_trk_done_valid       <= 1'b1;
      snp_trk_done.agent       <= item.agent;
      snp_trk_done.any_fwded   <= item.fwded;
      snp_trk_done.any_data    <= item.data;
      snp_trk_done.any_dirty   <= item.dirty;
      snp_trk_done.owner_final <= ST_I;
      jobs_active--;
      if (agent_is_binv(item.agent)) begin
        finish_slot_snoop(agent_binv(item.agent));
        return;
      end
      index = agent_trk(item.agent);
      if (rec[index].ack_sent) cov_ack_before_snoop++;
      rec[index].snp_done = 1'b1;
      rec[index].fwded    = item.fwded;
      rec[index].snp_data = item.data;
    end
  endtask

  function automatic bit data_sent(agent_t agent);
    if (agent_is_binv(agent)) return binv[agent_binv(agent)].data_in;
    return rec[agent_trk(agent)].snp_data_sent;
  endfunction

  function automatic void finish_slot_snoop(int slot);
    binv[slot].snp_done = 1'b1;
    if (!binv[slot].buf_held) mark_slot_ready(slot);
  endfunction

  task automatic drive_event();
    int chosen;
    dat_trk_evt_valid <= 1'b0;
    chosen = -1;
    for (int position = 0; position < evt_queue.size(); position++) begin
      if (evt_queue[position].due <= cycle) begin
        chosen = position;
        break;
      end
    end
    if (chosen >= 0) begin
      dat_trk_evt_t evt;
      int           index;
      evt = evt_queue[chosen].evt;
      evt_queue.delete(chosen);
      dat_trk_evt_valid <= 1'b1;
      dat_trk_evt       <= evt;
      if (agent_is_binv(evt.agent)) begin
        binv[agent_binv(evt.agent)].data_in = 1'b1;
        binv[agent_binv(evt.agent)].dirty   = evt.pass_dirty;
        return;
      end
      index = agent_trk(evt.agent);
      if (rec[index].atomic) begin
        atomic_event(index, evt);
        return;
      end
      if (!rec[index].buf_held) fail($sformatf("data for tracker %0d with no line", index));
      case (evt.kind)
        DEV_SNOOP_DATA: begin
          rec[index].snp_data_sent = 1'b1;
          if (!rec[index].flow.data_from_req) begin
            rec[index].data_in  = 1'b1;
            rec[index].dirty    = evt.pass_dirty;
            rec[index].data_err = evt.err;
          end
        end
        DEV_MEM_DATA: begin
          rec[index].data_in  = 1'b1;
          rec[index].data_err = evt.err;
        end
        default: rec[index].data_in = 1'b1;
      endcase
    end
  endtask

  // Write data goes to the operand line, snoop data and memory data to the old line
  function automatic void atomic_event(int index, dat_trk_evt_t evt);
    case (evt.kind)
      DEV_WRITE_DATA: begin
        if (!rec[index].operand_held)
          fail($sformatf("operand for tracker %0d with no line", index));
        rec[index].operand_in = 1'b1;
      end
      DEV_SNOOP_DATA: begin
        if (!rec[index].old_held) fail($sformatf("snoop data for tracker %0d with no line", index));
        rec[index].snp_data_sent = 1'b1;
        rec[index].old_in        = 1'b1;
      end
      default: begin
        if (!rec[index].old_held) fail($sformatf("read data for tracker %0d with no line", index));
        rec[index].old_in   = 1'b1;
        rec[index].read_err = evt.err;
      end
    endcase
  endfunction

  // The run starts once both messages are in and every snoop has answered
  task automatic check_amo_run();
    int        index;
    amo_item_t item;
    int        holding_one;
    holding_one = 0;
    for (int candidate = 0; candidate < NUM_TRK; candidate++) begin
      if (rec[candidate].busy && rec[candidate].atomic && rec[candidate].old_held &&
          !rec[candidate].operand_used) begin
        holding_one++;
      end
    end
    if (holding_one > 1) fail($sformatf("%0d atomics hold one of their two lines", holding_one));
    if (!trk_dat_amo_valid || !amo_ready) return;
    index = trk_dat_amo.trk;
    if (!rec[index].busy || !rec[index].atomic || rec[index].amo_run) begin
      fail($sformatf("atomic run of tracker %0d not expected", index));
      return;
    end
    if (!rec[index].old_held || !rec[index].operand_held || !rec[index].old_in ||
        !rec[index].operand_in || !snoop_over(
            index
        )) begin
      fail($sformatf("atomic run of tracker %0d before its data is in", index));
    end
    if (trk_dat_amo.old_line != rec[index].old_line ||
        trk_dat_amo.operand_line != rec[index].operand_line ||
        trk_dat_amo.opcode != rec[index].op || trk_dat_amo.size != rec[index].size ||
        trk_dat_amo.amo_op != rec[index].amo_op || trk_dat_amo.data_id != rec[index].offset[5] ||
        trk_dat_amo.offset != rec[index].offset[4:0]) begin
      fail($sformatf("atomic run fields of tracker %0d are wrong: %p", index, trk_dat_amo));
    end
    rec[index].amo_run = 1'b1;
    item.trk = trk_idx_t'(index);
    // The data buffer takes one run at a time, for a variable number of cycles
    item.due = cycle + AmoLatency + $urandom_range(0, 3);
    amo_queue.push_back(item);
  endtask

  task automatic drive_amo_done();
    amo_done_valid <= 1'b0;
    amo_done_trk   <= '0;
    if (amo_queue.size() == 0 || amo_queue[0].due != cycle + 1) return;
    amo_done_valid <= 1'b1;
    amo_done_trk   <= amo_queue[0].trk;
    rec[amo_queue[0].trk].amo_done = 1'b1;
    void'(amo_queue.pop_front());
  endtask

  task automatic drive_amo_ready();
    amo_ready <= amo_queue.size() == 0 && !(trk_dat_amo_valid && amo_ready);
  endtask

  task automatic drive_beat();
    int chosen;
    ar_beat_now <= 1'b0;
    chosen = -1;
    for (int position = 0; position < beat_queue.size(); position++) begin
      if (beat_queue[position].due <= cycle) begin
        chosen = position;
        break;
      end
    end
    if (chosen >= 0) begin
      beat_item_t item;
      item = beat_queue[chosen];
      beat_queue.delete(chosen);
      ar_beat_now    <= 1'b1;
      ar_beat_trk    <= item.trk;
      ar_beat_number <= item.beat;
      dat_trk_rid    <= item.trk;
      if (item.beat == 0) begin
        item.beat = 1;
        item.due  = cycle + ((beat_gap > 0) ? beat_gap : $urandom_range(1, 3));
        beat_queue.push_back(item);
      end
    end
  endtask

  task automatic drive_bresp();
    axi_trk_b_valid <= 1'b0;
    for (int position = 0; position < b_queue.size(); position++) begin
      if (b_queue[position].due <= cycle) begin
        axi_trk_b_valid <= 1'b1;
        axi_trk_b.agent <= b_queue[position].agent;
        axi_trk_b.err   <= b_queue[position].err;
        rec[agent_trk(b_queue[position].agent)].bresp_done = 1'b1;
        rec[agent_trk(b_queue[position].agent)].bresp_err  = b_queue[position].err;
        b_queue.delete(position);
        break;
      end
    end
  endtask

  task automatic drive_rsp_in();
    rsp_item_t item;
    int        chosen;
    rsp_in_valid <= 1'b0;
    chosen = -1;
    for (int position = 0; position < rsp_in_queue.size(); position++) begin
      if (hold_entry_acks && dbid_is_ack(
              rsp_in_queue[position].flit.dbid
          ) && !rsp_in_queue[position].unexpected) begin
        continue;
      end
      if (rsp_in_queue[position].due <= cycle) begin
        chosen = position;
        break;
      end
    end
    // Stray flits: a snoop response, a CompAck nobody waits for, a bad opcode
    if (chosen < 0 && traffic_on && $urandom_range(99) < 3) begin
      item.due         = cycle;
      item.flit        = '0;
      item.flit.src_id = node_id_t'($urandom_range(NUM_REQ - 1));
      item.flit.txn_id = txn_id_t'($urandom);
      item.unexpected  = 1'b1;
      case ($urandom_range(
          3
      ))
        0: begin
          item.flit.opcode = RSP_SNP_RESP;
          item.unexpected  = 1'b0;
        end
        1: begin
          item.flit.opcode = RSP_COMP_ACK;
          item.flit.dbid   = dbid_t'($urandom_range(NUM_TRK, 255));
          // Entries are hit only by the directed CompAck cases
          if (table_on && dbid_is_ack(item.flit.dbid)) item.flit.dbid = 8'hff;
        end
        2: begin
          int index;
          index = $urandom_range(NUM_TRK - 1);
          item.flit.opcode = RSP_COMP_ACK;
          item.flit.dbid = dbid_t'(index);
          // A tracker that waits for its CompAck gets a harmless flit instead
          if (rec[index].busy && rec[index].looked_up && rec[index].flow.wait_comp_ack &&
              !rec[index].ack_sent) begin
            item.flit.opcode = RSP_SNP_RESP_FWDED;
            item.unexpected  = 1'b0;
          end
        end
        default: item.flit.opcode = RSP_COMP;
      endcase
      rsp_in_queue.push_back(item);
      chosen = rsp_in_queue.size() - 1;
    end
    if (chosen >= 0) begin
      item = rsp_in_queue[chosen];
      rsp_in_queue.delete(chosen);
      rsp_in_valid <= 1'b1;
      rsp_in_flit  <= item.flit;
      if (item.flit.opcode == RSP_COMP_ACK && !item.unexpected) begin
        if (dbid_is_ack(item.flit.dbid)) begin
          ack_entry[dbid_ack_entry(item.flit.dbid)].acked        = 1'b1;
          ack_entry[dbid_ack_entry(item.flit.dbid)].ack_cycle    = cycle;
          ack_entry[dbid_ack_entry(item.flit.dbid)].settle_cycle = cycle;
          if (ack_entry[dbid_ack_entry(item.flit.dbid)].lost_owed) cov_entry_ack_before_reinstall++;
        end else begin
          rec[item.flit.dbid].ack_sent = 1'b1;
        end
      end
      if (item.unexpected) begin
        unexp_driven            = 1'b1;
        unexp_driven_log.is_dat = 1'b0;
        unexp_driven_log.src_id = item.flit.src_id;
        unexp_driven_log.txn_id = item.flit.txn_id;
        unexp_driven_log.opcode = item.flit.opcode;
      end
    end
  endtask

  task automatic drive_buffer();
    int free_line;
    for (int position = drain_queue.size() - 1; position >= 0; position--) begin
      if (drain_queue[position].due <= cycle) begin
        line_owner[drain_queue[position].line] = -1;
        drain_queue.delete(position);
      end
    end
    for (int position = 0; position < NUM_DATBUF; position++) begin
      if (line_pending[position] > 0 && $urandom_range(3) == 0) line_pending[position]--;
    end
    free_line = -1;
    for (int line = 0; line < NUM_DATBUF; line++) begin
      if (line_owner[line] == -1 && line_pending[line] == 0 && free_line < 0) free_line = line;
    end
    if (free_line < 0 && traffic_on) cov_buffer_full++;
    dat_trk_alloc_ready <= (free_line >= 0);
    dat_trk_alloc_line  <= (free_line >= 0) ? DATBUF_W'(free_line) : '0;
    dat_trk_send_ready  <= ($urandom_range(99) < ready_percent);
  endtask

  task automatic drive_intake();
    int       index;
    int       choice;
    int       count;
    req_op_e  op;
    req_rsp_t message;

    // Intake responses, held until taken
    if (req_trk_rsp_valid && trk_req_rsp_ready) begin
      intake_queue.push_back(req_trk_rsp);
      intake_busy = 1'b0;
    end
    if (!intake_busy && traffic_on && $urandom_range(99) < 4) begin
      message.tgt_id = node_id_t'($urandom_range(NUM_REQ - 1));
      message.txn_id = txn_id_t'($urandom_range(8'hc0, 8'hff));
      message.err    = ERR_OK;
      case ($urandom_range(
          2
      ))
        0: message.opcode = RSP_RETRY_ACK;
        1: message.opcode = RSP_CREDIT_GRANT;
        default: begin
          message.opcode = RSP_COMP;
          message.err    = ERR_NDERR;
        end
      endcase
      req_trk_rsp_valid <= 1'b1;
      req_trk_rsp       <= message;
      intake_busy = 1'b1;
    end else if (!intake_busy) begin
      req_trk_rsp_valid <= 1'b0;
    end

    // Allocation
    req_trk_alloc <= '0;
    if (!traffic_on || $urandom_range(99) >= alloc_percent) return;
    count = 0;
    for (int candidate = 0; candidate < NUM_TRK; candidate++) begin
      if (trk_req_free[candidate] && !rec[candidate].busy) count++;
    end
    if (count == 0) return;
    choice = $urandom_range(count - 1);
    index  = -1;
    for (int candidate = 0; candidate < NUM_TRK && index < 0; candidate++) begin
      if (trk_req_free[candidate] && !rec[candidate].busy) begin
        if (choice == 0) index = candidate;
        choice--;
      end
    end

    // With the table on, more lines are in use, so that held entries can fill it
    issue_alloc(index, pick_op(), $urandom_range((table_on ? Slots : RandomSlots) - 1),
                $urandom_range(PriorKinds - 1));
  endtask

  function automatic req_op_e pick_op();
    if (atomic_percent > 0 && $urandom_range(99) < atomic_percent) begin
      return req_op_e'(REQ_ATOMIC_STORE + $urandom_range(3));
    end
    case ($urandom_range(
        19
    ))
      0, 1, 2:        return REQ_READ_SHARED;
      3, 4, 5:        return REQ_READ_UNIQUE;
      6, 7:           return REQ_CLEAN_UNIQUE;
      8:              return REQ_MAKE_UNIQUE;
      9:              return REQ_EVICT;
      10, 11, 12, 13: return REQ_WRITE_BACK_FULL;
      14:             return REQ_READ_ONCE;
      15:             return REQ_WRITE_UNIQUE_FULL;
      16, 17:         return REQ_WRITE_UNIQUE_PTL;
      default:        return REQ_READ_SHARED;
    endcase
  endfunction

  // Drive an allocation for the next cycle and record its transaction
  task automatic issue_alloc(int index, req_op_e op, int slot, int prior_kind);
    node_id_t source;
    if (op_is_io(op) || (op_is_atomic(op) && $urandom_range(3) == 0)) begin
      source = node_id_t'($urandom_range(NUM_CORES, NUM_REQ - 1));
    end else begin
      source = node_id_t'($urandom_range(NUM_CORES - 1));
    end
    if (source >= NUM_CORES && (prior_kind == PriorShListed || prior_kind == PriorExOwn)) begin
      prior_kind = PriorShOther;
    end
    rec[index]             = empty_rec();
    rec[index].busy        = 1'b1;
    rec[index].atomic      = op_is_atomic(op);
    rec[index].op          = op;
    rec[index].src         = source;
    rec[index].txn         = txn_id_t'(txn_counter % 8'hc0);
    rec[index].slot        = slot;
    rec[index].prior_kind  = prior_kind;
    rec[index].ok_cycle    = -1;
    rec[index].alloc_cycle = cycle + 1;
    rec[index].park_cycle  = 0;
    if (rec[index].atomic) begin
      rec[index].size   = (op == REQ_ATOMIC_COMPARE) ? $urandom_range(1, 4) : $urandom_range(3);
      rec[index].offset = 6'($urandom_range(63) >> rec[index].size) << rec[index].size;
      rec[index].amo_op = amo_op_e'($urandom_range(7));
    end

    // TxnIDs stay unique among busy trackers, which the CompAck DBIDs rely on
    while (txn_taken(
        index
    )) begin
      txn_counter++;
      rec[index].txn = txn_id_t'(txn_counter % 8'hc0);
    end
    txn_counter++;
    req_trk_alloc.valid  <= 1'b1;
    req_trk_alloc.trk    <= trk_idx_t'(index);
    req_trk_alloc.opcode <= op;
    req_trk_alloc.src_id <= source;
    req_trk_alloc.txn_id <= rec[index].txn;
    req_trk_alloc.line   <= slot_line[slot];
    req_trk_alloc.offset <= rec[index].offset;
    req_trk_alloc.size   <= rec[index].size;
    req_trk_alloc.amo_op <= rec[index].amo_op;
    idle_cycles = 0;
  endtask

  task automatic drive_readies();
    dir_trk_req_ready <= ($urandom_range(99) < ready_percent);
    axi_trk_ar_ready  <= ($urandom_range(99) < ready_percent);
    axi_trk_aw_ready  <= ($urandom_range(99) < ready_percent);
    rsp_out_ready     <= ($urandom_range(99) < ready_percent);
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // The buffer streams a beat that is not for a buffer line
  assign stream_beat = table_on && ar_beat_now && !trk_dat_rhdr.to_buffer;
  assign stream_last = table_on && ar_beat_now && (ar_beat_number == 1);

  // One tracker's port traffic, with +trace=N
  task automatic trace_cycle();
    if (dir_trk_rsp_valid && dir_trk_rsp.trk == trace_trk)
      $display("T %0d dir rsp %p", cycle, dir_trk_rsp);
    if (trk_dir_req_valid && dir_trk_req_ready && trk_dir_req.trk == trace_trk)
      $display("T %0d dir req %p", cycle, trk_dir_req);
    if (trk_dat_free_valid && line_owner[trk_dat_free_line] == trace_trk)
      $display("T %0d free line %0d", cycle, trk_dat_free_line);
    if (trk_dat_alloc_valid && dat_trk_alloc_ready && agent_trk(trk_dat_alloc_agent) == trace_trk)
      $display("T %0d alloc line %0d kind %p", cycle, dat_trk_alloc_line, trk_dat_alloc_kind);
    if (rsp_out_valid && rsp_out_flit.txn_id == rec[trace_trk].txn)
      $display("T %0d rsp out %p", cycle, rsp_out_flit);
    if (trk_axi_aw_valid && axi_trk_aw_ready && agent_trk(trk_axi_aw.agent) == trace_trk)
      $display("T %0d aw %p", cycle, trk_axi_aw);
    if (axi_trk_b_valid && agent_trk(axi_trk_b.agent) == trace_trk)
      $display("T %0d bresp %p", cycle, axi_trk_b);
    if (trk_dat_amo_valid && trk_dat_amo.trk == trace_trk) $display("T %0d amo run", cycle);
    if (amo_done_valid && amo_done_trk == trace_trk) $display("T %0d amo done", cycle);
    if (dat_trk_evt_valid && agent_trk(dat_trk_evt.agent) == trace_trk)
      $display("T %0d evt %p", cycle, dat_trk_evt);
    if (trk_req_free[trace_trk]) $display("T %0d free", cycle);
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (lock_seen[index].valid && trk_dir_lock[index].loc != lock_seen[index])
        $display(
            "T %0d lock %0d changes from %p to %p",
            cycle,
            index,
            lock_seen[index],
            trk_dir_lock[index].loc
        );
    end
    $display("T %0d lock %p", cycle, trk_dir_lock[trace_trk]);
  endtask

  bit alloc_now;
  trk_idx_t alloc_now_trk;

  always @(posedge clk) begin
    cycle++;
    idle_cycles++;
    if (idle_cycles > WatchdogLimit) begin
      $fatal(1, "watchdog: no allocation or release for %0d cycles", WatchdogLimit);
    end
    if (!rst_n || in_reset) begin
      // Inputs stay quiet in reset
    end else begin
      alloc_now     = req_trk_alloc.valid;
      alloc_now_trk = req_trk_alloc.trk;

      // Observe the cycle that ends here
      if (trace_trk >= 0) trace_cycle();
      check_rsp_out();
      observe_lost();
      observe_purge();
      observe_claim_meet();
      observe_wakes();
      check_slots();
      observe_cleared();
      check_releases();
      observe_entries();
      settle_alloc();
      settle_lookup();
      check_locks();
      check_dir_request();
      check_wakes();
      check_entry_port();
      check_fast_read();
      check_snoop_job();
      check_buffer_alloc();
      check_beat();
      check_send();
      check_free();
      check_read();
      check_write();
      check_amo_run();
      check_unexpected();
      if (alloc_now) begin
        pending_alloc     = 1'b1;
        pending_alloc_trk = alloc_now_trk;
        if (chain[rec[alloc_now_trk].slot].size() == 1) begin
          if (u_dut.entry_release[chain[rec[alloc_now_trk].slot][0]]) cov_same_cycle++;
        end
      end

      // Drive the next cycle
      drive_dir_response();
      drive_lost();
      drive_amo_done();
      drive_amo_ready();
      drive_snoop();
      drive_event();
      drive_beat();
      drive_bresp();
      drive_rsp_in();
      drive_buffer();
      drive_readies();
      drive_intake();
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic quiet_inputs();
    lost_valid           <= 1'b0;
    lost                 <= '0;
    purge_valid          <= 1'b0;
    purge_set            <= '0;
    purge_core           <= '0;
    req_trk_alloc        <= '0;
    req_trk_rsp_valid    <= 1'b0;
    req_trk_rsp          <= '0;
    rsp_out_ready        <= 1'b0;
    rsp_in_valid         <= 1'b0;
    rsp_in_flit          <= '0;
    dir_trk_req_ready    <= 1'b0;
    dir_trk_rsp_valid    <= 1'b0;
    dir_trk_rsp          <= '0;
    dir_binv_start_valid <= 1'b0;
    dir_binv_start       <= '0;
    snp_trk_job_ready    <= 1'b0;
    snp_trk_free_jobs    <= '0;
    snp_trk_done_valid   <= 1'b0;
    snp_trk_done         <= '0;
    dat_trk_alloc_ready  <= 1'b0;
    dat_trk_alloc_line   <= '0;
    dat_trk_send_ready   <= 1'b0;
    dat_trk_evt_valid    <= 1'b0;
    dat_trk_evt          <= '0;
    dat_trk_rid          <= '0;
    axi_trk_ar_ready     <= 1'b0;
    axi_trk_aw_ready     <= 1'b0;
    axi_trk_b_valid      <= 1'b0;
    axi_trk_b            <= '0;
    amo_done_valid       <= 1'b0;
    amo_ready            <= 1'b1;
    amo_done_trk         <= '0;
  endtask

  task automatic apply_reset(int cycles);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    quiet_inputs();
    repeat (cycles) @(posedge clk);
    clear_models();
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = 1'b0;
      for (int index = 0; index < NUM_TRK; index++) busy |= rec[index].busy;
      for (int slot = 0; slot < NUM_BINV; slot++) busy |= binv[slot].busy;
      for (int entry = 0; entry < NUM_ACK; entry++) begin
        busy |= ack_entry[entry].claimed || ack_entry[entry].held;
      end
      if (!busy && dir_pipe.size() == 0) break;
      @(posedge clk);
      waited++;
    end
    #1;
  endtask

  // Zero-load ReadShared miss: the read request is in D3, four cycles after
  // the allocation cycle I1
  task automatic zero_load_read();
    int alloc_cycle;
    int read_cycle;
    alloc_percent = 0;
    ready_percent = 100;
    park_percent  = 0;
    traffic_on    = 1'b1;
    @(posedge clk);
    #1;
    issue_alloc(3, REQ_READ_SHARED, 0, PriorInv);
    alloc_cycle = 0;
    read_cycle  = -1;
    for (int wait_cycle = 0; wait_cycle < 20 && read_cycle < 0; wait_cycle++) begin
      @(posedge clk);
      if (trk_axi_ar_valid && trk_axi_ar.trk == 3) read_cycle = wait_cycle;
    end
    if (read_cycle - alloc_cycle != DirLatency) begin
      fail($sformatf(
           "zero-load read request %0d cycles after I1, expected %0d",
           read_cycle - alloc_cycle,
           DirLatency
           ));
    end else begin
      $display("zero-load ReadShared: read request in D3, %0d cycles after I1 (ARVALID at %0d)",
               read_cycle - alloc_cycle, read_cycle - alloc_cycle + 2);
    end
    wait_idle(500);
  endtask

  // A slot on a line that no tracker holds takes the arrivals of that line,
  // which look up only after its CLEARED response
  task automatic directed_behind_slot();
    int waited;
    traffic_on    = 1'b0;
    ready_percent = 100;
    wait_idle(20000);
    alloc_percent = 0;
    traffic_on    = 1'b1;
    park_percent  = 100;
    forced_victim = 4;
    max_delay     = 30;
    @(posedge clk);
    #1;
    issue_alloc(10, REQ_READ_SHARED, 0, PriorInv);
    waited = 0;
    while (busy_slot_of(
        slot_line[4]
    ) < 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    park_percent  = 0;
    forced_victim = -1;
    slot_first    = 1'b0;
    owners_only   = 1'b0;
    if (waited >= 100) fail("directed: no slot started on the chosen line");
    #1;
    issue_alloc(11, REQ_READ_UNIQUE, 4, PriorShOther);
    @(posedge clk);
    #1;
    issue_alloc(12, REQ_WRITE_BACK_FULL, 4, PriorExOwn);
    @(posedge clk);
    #1;
    issue_alloc(13, REQ_READ_SHARED, 4, PriorInv);
    wait_idle(20000);
  endtask

  // The flows test keeps every response on the tracker index by holding the
  // table's offer low, so that the fallback path runs under full load
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "flows";
    table_on = (test_name != "flows");
    if (!table_on) force u_dut.u_handover.u_ack.offer_valid_q = 1'b0;
  end

  // Every slot busy at once, each owner parked, with slow snoop answers
  task automatic directed_all_slots();
    int waited;
    int busy_count;
    traffic_on    = 1'b0;
    ready_percent = 100;
    wait_idle(20000);
    alloc_percent = 0;
    traffic_on    = 1'b1;
    park_percent  = 100;
    slot_first    = 1'b1;
    max_delay     = 300;
    waited        = 0;
    busy_count    = 0;
    while (busy_count < NUM_BINV && waited < 30000) begin
      @(posedge clk);
      #1;
      waited++;
      busy_count = 0;
      for (int slot = 0; slot < NUM_BINV; slot++) if (binv[slot].busy) busy_count++;
      for (int index = 20; index < 40; index++) begin
        if (!rec[index].busy && trk_req_free[index]) begin
          issue_alloc(index, REQ_READ_SHARED, index % RandomSlots, PriorInv);
          break;
        end
      end
    end
    park_percent = 0;
    slot_first   = 1'b0;
    if (busy_count < NUM_BINV) fail("directed: the slots were never all busy");
    wait_idle(20000);
  endtask

  // A tracker parked without a slot while no lock is held and no slot is
  // busy is woken by a DONE that leaves its line INV after a hit
  task automatic directed_free_wake();
    int waited;
    traffic_on    = 1'b0;
    ready_percent = 100;
    wait_idle(20000);
    alloc_percent    = 0;
    traffic_on       = 1'b1;
    park_percent     = 100;
    force_retry_park = 1'b1;
    @(posedge clk);
    #1;
    issue_alloc(45, REQ_READ_SHARED, 2, PriorInv);
    waited = 0;
    while (rec[45].park_kind != ParkRetry && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    force_retry_park = 1'b0;
    park_percent     = 0;
    if (waited >= 100) fail("directed: tracker 45 did not park without a slot");
    repeat (20) @(posedge clk);
    if (rec[45].looked_up) fail("directed: tracker 45 replayed with no wake event");
    #1;
    issue_alloc(46, REQ_WRITE_UNIQUE_FULL, 3, PriorShOther);
    waited = 0;
    while (!rec[45].looked_up && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!rec[45].looked_up) fail("directed: tracker 45 not woken by a line left INV");
    else cov_free_wake++;
    wait_idle(20000);
  endtask

  // Cases each test must reach
  task automatic check_coverage();
    bit table_ok;
    bit atomic_ok;
    bit reinstall_ok;
    if (test_name == "flows" || test_name == "mix") begin
      for (int op = 1; op <= 9; op++) begin
        for (int kind = 0; kind < PriorKinds; kind++) begin
          if (op >= 7 && (kind == PriorShListed || kind == PriorExOwn)) continue;
          if (cov_flow[op][kind] == 0)
            fail($sformatf("flow of opcode %0d with prior kind %0d never ran", op, kind));
        end
      end
      if (cov_fwd_dirty == 0 || cov_fwd_owner_gone == 0 || cov_data_to_home == 0 ||
          cov_wb_clean == 0 || cov_wb_dirty == 0 || cov_ack_before_snoop == 0 || cov_park == 0 ||
          cov_kill == 0 || cov_unexp == 0 || cov_buffer_full == 0 || cov_park_owner == 0 ||
          cov_park_retry == 0 || cov_wait == 0 || cov_binv_done == 0 || cov_binv_dirty == 0 ||
          cov_behind_slot == 0 || cov_side_slot == 0 || cov_wake == 0 || cov_free_pair == 0 ||
          cov_slot_peak < NUM_BINV || cov_free_wake == 0) begin
        fail("a race or corner case was not reached");
      end
    end
    table_ok = (cov_handover_comp != 0) && (cov_handover_send != 0) && (cov_handover_stream != 0) &&
        (cov_entry_ack != 0) && (cov_behind_entry != 0);
    if (table_on && !table_ok && test_name != "lost_window" && test_name != "stream_loss" &&
        test_name != "purge_reinstall" && test_name != "kept_lost" &&
        test_name != "reinstall_wait") begin
      fail("a CompAck table case was not reached");
    end
    if ((test_name == "ack" || test_name == "mix") && cov_claim_meet == 0) begin
      fail("no claims met in one cycle");
    end
    if ((test_name == "ack" || test_name == "mix") && cov_table_full == 0) begin
      fail("no response met a full CompAck table");
    end
    atomic_ok = (cov_atomic[0] != 0) && (cov_atomic[1] != 0) && (cov_atomic[2] != 0) &&
        (cov_atomic[3] != 0);
    if (test_name == "atomic") begin
      atomic_ok &= (cov_atomic_snoop_data != 0) && (cov_atomic_read != 0) &&
          (cov_atomic_read_err != 0) && (cov_atomic_write_err != 0) &&
          (cov_atomic_requester_snooped != 0);
    end
    if ((test_name == "atomic" || test_name == "mix") && !atomic_ok) begin
      fail("an atomic case was not reached");
    end
    reinstall_ok = (cov_lost_trk != 0) && (cov_reinstall_done != 0);
    if (test_name == "reinstall") begin
      reinstall_ok &= (cov_entry_wait != 0) && (cov_entry_park != 0) &&
          (cov_entry_owner_start != 0) && (cov_entry_owner_cleared != 0) &&
          (cov_entry_park_held != 0) && (cov_entry_wake != 0);
    end
    if (test_name == "reinstall") begin
      reinstall_ok &= (cov_lost_entry != 0) && (cov_reinstall_park != 0) &&
          (cov_reinstall_wait != 0) && (cov_reinstall_owner != 0) &&
          (cov_entry_ack_before_reinstall != 0);
    end
    if ((test_name == "reinstall" || test_name == "mix") && !reinstall_ok) begin
      fail("a re-install case was not reached");
    end
    if (test_name == "reinstall_wait") begin
      for (int index = 0; index < WaitCases; index++) begin
        if (cov_wait_case[index] == 0) begin
          fail($sformatf("re-install WAIT case %0d was not reached", index));
        end
      end
    end
    if (test_name == "purge_reinstall" && (cov_purge_edit < 2 || cov_purge_reinstall < 2)) begin
      fail("a purge did not reach both re-install cases");
    end
    if (test_name == "stream_loss") begin
      for (int offset = 0; offset <= 3; offset++) begin
        if (!cov_stream_offsets[offset]) begin
          fail($sformatf("no loss on streamed beat offset %0d", offset));
        end
      end
    end
    if (test_name == "lost_window") begin
      for (int offset = 0; offset <= LOST_WATCH + 1; offset++) begin
        if (!cov_watch_offsets[offset]) begin
          fail($sformatf("no tracker pulse %0d cycles after the finish", offset));
        end
        if (offset <= LOST_WATCH && !cov_entry_watch_offsets[offset]) begin
          fail($sformatf("no CompAck entry pulse %0d cycles after the finish", offset));
        end
      end
    end
  endtask

  // Set by a forked watcher of the directed test; the simulator used for
  // coverage takes no ref argument in a task that waits on the clock
  bit directed_flag;

  task automatic wait_for(string what, int limit);
    int waited;
    waited = 0;
    while (!directed_flag && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!directed_flag) begin
      fail($sformatf("directed: %s did not happen within %0d cycles", what, limit));
    end
  endtask

  task automatic quiet_directed();
    traffic_on    = 1'b0;
    ready_percent = 100;
    wait_idle(20000);
    alloc_percent = 0;
    park_percent  = 0;
    max_delay     = 8;
    traffic_on    = 1'b1;
    @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  task automatic random_phases(int cycles);
    for (int phase = 0; phase * 1000 < cycles; phase++) begin
      alloc_percent = $urandom_range(5, 90);
      ready_percent = $urandom_range(30, 100);
      park_percent  = $urandom_range(0, 8);

      // Every fourth phase parks often, so that many slots finish together
      owners_only   = 1'b0;
      if (phase % 4 == 3) begin
        owners_only   = $urandom_range(1);
        park_percent  = $urandom_range(30, 70);
        alloc_percent = $urandom_range(60, 90);
        max_delay     = $urandom_range(30, 60);
      end
      max_delay = $urandom_range(2, 40);
      traffic_on = 1'b1;

      // Now and then the CompAcks to the table are held, so that it fills
      hold_entry_acks = table_on && (phase % 5 == 2);
      if (phase * 1000 == ResetCycle) begin
        // Reset in mid-traffic, then an allocation in the first cycle after it
        apply_reset(3);
        issue_alloc(7, REQ_READ_UNIQUE, 2, PriorShOther);
      end
      repeat (300) @(posedge clk);
      hold_entry_acks = 1'b0;
      repeat (700) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // CompAck table
  // ==========================================================================

  task automatic stray_ack(int entry, node_id_t source);
    rsp_item_t item;
    item.due         = cycle;
    item.unexpected  = 1'b1;
    item.flit        = '0;
    item.flit.tgt_id = HomeId;
    item.flit.src_id = source;
    item.flit.txn_id = txn_id_t'($urandom);
    item.flit.opcode = RSP_COMP_ACK;
    item.flit.dbid   = ack_dbid(ack_idx_t'(entry));
    rsp_in_queue.push_back(item);
    cov_stray_entry_ack++;
  endtask

  task automatic directed_ack();
    int handovers;
    int full_before;
    quiet_directed();

    // A streamed miss hands over to the lowest entry, and a request for the
    // same line waits for the CompAck
    hold_entry_acks = 1'b1;
    issue_alloc(3, REQ_READ_SHARED, 10, PriorInv);
    directed_flag = 1'b0;
    fork
      begin
        while (!ack_entry[0].held) @(posedge clk);
        directed_flag = 1'b1;
      end
    join_none
    wait_for("hand-over of a streamed read to entry 0", 200);
    disable fork;
    @(posedge clk);
    #1;
    issue_alloc(4, REQ_READ_UNIQUE, 10, PriorShOther);

    // CompAcks that the table must drop: one from another node to the held
    // entry, one to a free entry
    stray_ack(0, rec[3].src ^ node_id_t'(1));
    repeat (3) @(posedge clk);
    #1;
    stray_ack(NUM_ACK - 1, rec[3].src);
    repeat (80) @(posedge clk);
    if (rec[4].looked_up || rec[4].in_dir) fail("directed: a lookup went past a held entry");
    if (!ack_entry[0].held) fail("directed: entry 0 let its line go before its CompAck");
    hold_entry_acks = 1'b0;
    wait_idle(2000);

    // Comp hand-overs, and a forwarded read that keeps the tracker index
    handovers = cov_handover_comp;
    issue_alloc(5, REQ_CLEAN_UNIQUE, 11, PriorShListed);
    @(posedge clk);
    #1;
    issue_alloc(6, REQ_MAKE_UNIQUE, 12, PriorInv);
    @(posedge clk);
    #1;
    issue_alloc(7, REQ_READ_SHARED, 13, PriorExOther);
    @(posedge clk);
    #1;
    issue_alloc(8, REQ_READ_UNIQUE, 14, PriorCoarse);
    wait_idle(2000);
    if (cov_handover_comp < handovers + 2) fail("directed: a Comp did not hand over");

    // Table full: every entry holds a line, so the next read keeps its
    // tracker until its own CompAck
    hold_entry_acks = 1'b1;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      issue_alloc(20 + entry, REQ_READ_SHARED, 10 + entry, PriorInv);
      @(posedge clk);
      #1;
    end
    directed_flag = 1'b0;
    fork
      begin
        while (free_entries() != 0) @(posedge clk);
        directed_flag = 1'b1;
      end
    join_none
    wait_for("a full CompAck table", 2000);
    disable fork;
    full_before = cov_table_full;
    @(posedge clk);
    #1;
    issue_alloc(50, REQ_READ_UNIQUE, 10 + NUM_ACK, PriorInv);
    directed_flag = 1'b0;
    fork
      begin
        while (rec[50].busy) @(posedge clk);
        directed_flag = 1'b1;
      end
    join_none
    wait_for("release of a read on its own CompAck", 2000);
    disable fork;
    if (cov_table_full == full_before) fail("directed: no response met a full table");
    if (rec[50].handed) fail("directed: a read handed over to a full table");
    hold_entry_acks = 1'b0;
    wait_idle(4000);

    // Reset empties the table, and a CompAck to an entry of before is dropped
    hold_entry_acks = 1'b1;
    for (int index = 0; index < 6; index++) begin
      issue_alloc(20 + index, REQ_READ_SHARED, 10 + index, PriorInv);
      @(posedge clk);
      #1;
    end
    repeat (150) @(posedge clk);
    if (free_entries() == NUM_ACK) fail("directed: no entry held a line at the reset");
    apply_reset(3);
    hold_entry_acks = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    stray_ack(0, node_id_t'(5));
    wait_idle(2000);
  endtask

  // ==========================================================================
  // Atomics
  // ==========================================================================

  task automatic directed_atomic();
    int kinds [6] = '{PriorInv, PriorShListed, PriorShOther, PriorExOwn, PriorExOther, PriorCoarse};
    int count;
    quiet_directed();
    count = 0;

    // Every opcode against every prior state, the owner answering with and
    // without data
    for (int op = 0; op < 4; op++) begin
      for (int kind = 0; kind < 6; kind++) begin
        for (int mode = 1; mode <= 2; mode++) begin
          owner_data_mode = mode;
          issue_alloc(count % NUM_TRK, req_op_e'(REQ_ATOMIC_STORE + op), 10 + (count % 8),
                      kinds[kind]);
          count++;
          wait_idle(2000);
          if (kinds[kind] != PriorExOwn && kinds[kind] != PriorExOther) break;
        end
      end
    end
    owner_data_mode = 0;

    // Read errors abort without a write, and a write error reaches the response
    forced_read_err = ERR_DERR;
    issue_alloc(1, REQ_ATOMIC_LOAD, 11, PriorInv);
    wait_idle(2000);
    forced_read_err = ERR_NDERR;
    issue_alloc(2, REQ_ATOMIC_STORE, 12, PriorShOther);
    wait_idle(2000);
    owner_data_mode = 2;
    forced_read_err = ERR_DERR;
    issue_alloc(3, REQ_ATOMIC_COMPARE, 13, PriorExOther);
    wait_idle(2000);
    owner_data_mode  = 0;
    forced_write_err = ERR_DERR;
    issue_alloc(4, REQ_ATOMIC_SWAP, 14, PriorInv);
    wait_idle(2000);
    forced_write_err = ERR_NDERR;
    issue_alloc(5, REQ_ATOMIC_STORE, 15, PriorExOwn);
    wait_idle(2000);

    // A read of the line right behind an atomic, with slow write responses
    max_delay = 60;
    issue_alloc(6, REQ_ATOMIC_LOAD, 16, PriorExOther);
    @(posedge clk);
    #1;
    issue_alloc(7, REQ_READ_SHARED, 16, PriorInv);
    @(posedge clk);
    #1;
    issue_alloc(8, REQ_ATOMIC_SWAP, 16, PriorInv);
    @(posedge clk);
    #1;
    issue_alloc(9, REQ_WRITE_UNIQUE_PTL, 16, PriorInv);
    wait_idle(4000);
    max_delay = 8;

    // Several atomics at once compete for buffer lines
    for (int index = 30; index < 42; index++) begin
      issue_alloc(index, req_op_e'(REQ_ATOMIC_STORE + index % 4), 10 + index % 12, $urandom_range(
                  PriorKinds - 1));
      @(posedge clk);
      #1;
    end
    wait_idle(8000);
  endtask

  // ==========================================================================
  // Re-install
  // ==========================================================================

  task automatic wait_lock(int index);
    int waited;
    waited = 0;
    while (!(rec[index].looked_up && rec[index].lock_loc.valid && !rec[index].lock_loc.in_vic &&
             cycle > rec[index].lock_from) && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 500) fail($sformatf("directed: tracker %0d never held a way", index));
    #1;
  endtask

  task automatic wait_reinstalled(int index);
    int waited;
    waited = 0;
    while ((rec[index].lost_owed || rec[index].reinstall_count == 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) fail($sformatf("directed: tracker %0d never re-installed", index));
  endtask

  task automatic directed_reinstall();
    int slot;
    int entry;
    int waited;
    quiet_directed();

    // DONE moves the lock, and a request behind waits for the re-install
    ways_only = 1'b1;
    max_delay = 120;
    issue_alloc(3, REQ_READ_UNIQUE, 10, PriorShOther);
    wait_lock(3);
    drive_lost_on(3);
    @(posedge clk);
    #1;
    issue_alloc(4, REQ_READ_SHARED, 10, PriorInv);
    wait_reinstalled(3);
    wait_idle(4000);

    // PARK without a slot, woken by another tracker's lock drop
    issue_alloc(5, REQ_READ_UNIQUE, 11, PriorShOther);
    wait_lock(5);
    forced_result = ForceParkRetry;
    drive_lost_on(5);
    repeat (20) @(posedge clk);
    #1;
    max_delay = 8;
    issue_alloc(6, REQ_READ_SHARED, 12, PriorInv);
    wait_reinstalled(5);
    wait_idle(4000);

    // WAIT on a slot, then the CLEARED of that slot
    max_delay = 120;
    issue_alloc(7, REQ_READ_UNIQUE, 13, PriorShOther);
    wait_lock(7);
    park_percent  = 100;
    forced_victim = 5;
    issue_alloc(8, REQ_READ_SHARED, 14, PriorInv);
    waited = 0;
    while (busy_slot_of(
        slot_line[5]
    ) < 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    park_percent  = 0;
    forced_victim = -1;
    slot          = busy_slot_of(slot_line[5]);
    if (slot < 0) begin
      fail("directed: no slot started for the WAIT case");
    end else begin
      forced_result = ForceWait;
      forced_slot   = slot;
      drive_lost_on(7);
    end
    wait_reinstalled(7);
    wait_idle(4000);

    // PARK with a slot of its own, then the reserved location
    issue_alloc(9, REQ_READ_UNIQUE, 15, PriorShOther);
    wait_lock(9);
    forced_result = ForceParkOwner;
    drive_lost_on(9);
    wait_reinstalled(9);
    wait_idle(4000);
    max_delay = 8;

    // An entry re-installs after DONE, PARK and WAIT, also after its
    // CompAck has come
    for (int round = 0; round < 5; round++) begin
      hold_entry_acks = 1'b1;
      issue_alloc(11 + round, REQ_READ_SHARED, 16 + round, PriorInv);
      waited = 0;
      entry  = -1;
      while (entry < 0 && waited < 300) begin
        @(posedge clk);
        waited++;
        if (rec[11+round].handed && ack_entry[rec[11+round].entry].held &&
            cycle > ack_entry[rec[11+round].entry].lock_from + 1) begin
          entry = rec[11+round].entry;
        end
      end
      #1;
      if (entry < 0) begin
        fail("directed: no entry took the read");
        continue;
      end
      if (trk_dir_lock[NUM_TRK+entry].loc.in_vic) begin
        hold_entry_acks = 1'b0;
        wait_idle(2000);
        continue;
      end
      if (round == 1) forced_result = ForceParkRetry;
      if (round == 4) forced_result = ForceParkOwner;
      if (round == 2) hold_entry_acks = 1'b0;
      if (round == 3) begin
        park_percent  = 100;
        forced_victim = 6;
        issue_alloc(30, REQ_READ_SHARED, 20, PriorInv);
        waited = 0;
        while (busy_slot_of(
            slot_line[6]
        ) < 0 && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        #1;
        park_percent  = 0;
        forced_victim = -1;
        forced_slot   = busy_slot_of(slot_line[6]);
        if (forced_slot < 0) fail("directed: no slot started for the entry's WAIT case");
        else forced_result = ForceWait;
      end
      drive_lost_on(NUM_TRK + entry);
      // A parked re-install waits for a wake event, which another read makes
      if (round == 1) begin
        repeat (12) @(posedge clk);
        #1;
        if (ack_entry[entry].parked && !ack_entry[entry].woken) cov_entry_park_held++;
        issue_alloc(31, REQ_READ_ONCE, 21, PriorShOther);
      end
      waited = 0;
      while (ack_entry[entry].held && ack_entry[entry].lost_owed && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      #1;
      if (ack_entry[entry].held && ack_entry[entry].lost_owed) begin
        fail($sformatf(
             "directed: entry %0d never re-installed (round %0d, park kind %0d, woken %b)",
             entry,
             round,
             ack_entry[entry].park_kind,
             ack_entry[entry].woken
             ));
      end
      hold_entry_acks = 1'b0;
      wait_idle(2000);
    end
    ways_only = 1'b0;
  endtask

  // ==========================================================================
  // Re-install answered WAIT
  // ==========================================================================

  // A client's re-install is on the port in this cycle
  function automatic bit reinstall_presented(int client);
    if (!trk_dir_req_valid || trk_dir_req.op != DIR_OP_REINSTALL) return 1'b0;
    if (client >= NUM_TRK) begin
      return trk_dir_req.client_ack && int'(trk_dir_req.trk[ACK_W-1:0]) == client - NUM_TRK;
    end
    return !trk_dir_req.client_ack && int'(trk_dir_req.trk) == client;
  endfunction

  // A slot on a victim line, started by a parked read of tracker owner. Its
  // snoop completion is held back until held_victim is cleared.
  task automatic start_held_slot(int owner, int owner_slot, int victim, output int slot);
    int waited;
    owners_only   = 1'b1;
    held_victim   = victim;
    park_percent  = 100;
    forced_victim = victim;
    issue_alloc(owner, REQ_READ_SHARED, owner_slot, PriorInv);
    waited = 0;
    while (busy_slot_of(
        slot_line[victim]
    ) < 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    park_percent  = 0;
    forced_victim = -1;
    owners_only   = 1'b0;
    slot          = busy_slot_of(slot_line[victim]);
    if (slot < 0) fail("directed: no slot started for a WAIT case");
  endtask

  // The answer names the slot. With the slot held, nothing may bring the
  // re-install back before the CLEARED of that slot: the client keeps its
  // line, the request chained behind it is not looked up, and a lock drop of
  // another tracker is no wake event for it. Once the CLEARED has come, the
  // re-install goes again within WaitResend cycles. With the CLEARED between
  // the acceptance and the answer, it goes again at once.
  task automatic wait_case(int client, int next, int line_slot, int other, int other_slot, int slot,
                           bit in_flight, int case_index);
    int waited;
    int answer_cycle;
    int cleared_cycle;
    int resend_cycle;
    int wakes_before;
    bit parked;
    bit is_entry;
    int entry;
    is_entry = (client >= NUM_TRK);
    entry    = client - NUM_TRK;

    // The loss, with the slot still held or its clear just accepted
    if (in_flight) begin
      held_victim = -1;
      waited      = 0;
      while (!binv[slot].clear_sent && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      #1;
      if (!binv[slot].clear_sent) fail("directed: the held slot never sent its clear");
      forced_result = ForceWaitCleared;
    end else begin
      forced_result = ForceWait;
    end
    forced_slot = slot;
    drive_lost_on(client);

    // The WAIT answer
    waited = 0;
    parked = 1'b0;
    while (!parked && waited < 100) begin
      @(posedge clk);
      #1;
      waited++;
      parked = is_entry ? (ack_entry[entry].parked && ack_entry[entry].park_kind == ParkWait) :
          (rec[client].parked && rec[client].park_kind == ParkWait);
      if (!parked && forced_result == ForceNone) break;
    end
    if (!parked) begin
      fail($sformatf("directed: re-install of client %0d was not answered WAIT", client));
      forced_result = ForceNone;
      held_victim   = -1;
      return;
    end
    answer_cycle = cycle;

    if (in_flight) begin
      // The CLEARED came after the acceptance, so the re-install goes again
      resend_cycle = -1;
      for (int step = 0; step < WaitResend && resend_cycle < 0; step++) begin
        if (reinstall_presented(client)) resend_cycle = cycle;
        else begin
          @(posedge clk);
          #1;
        end
      end
      if (resend_cycle < 0) begin
        fail($sformatf(
             "client %0d waited after a WAIT whose slot %0d cleared while it was in the directory",
             client,
             slot
             ));
      end else begin
        cov_wait_case[case_index]++;
      end
      return;
    end

    // The client's own flow goes on, a successor arrives on the line and
    // another tracker drops its lock
    held_tracker = -1;
    if (is_entry) hold_entry_acks = 1'b0;
    wakes_before = last_wake_cycle;
    issue_alloc(next, REQ_READ_SHARED, line_slot, PriorInv);
    @(posedge clk);
    #1;
    issue_alloc(other, REQ_READ_ONCE, other_slot, PriorShOther);
    for (int step = 0; step < WaitHold; step++) begin
      @(posedge clk);
      #1;
      if (reinstall_presented(client)) begin
        fail($sformatf(
             "client %0d sent its re-install again before the CLEARED of slot %0d", client, slot));
      end
      if (rec[next].looked_up) begin
        fail($sformatf(
             "tracker %0d looked up behind client %0d, which owes its re-install", next, client));
      end
      if (is_entry ? (u_dut.u_handover.u_ack.status_q[entry] == 0) : trk_req_free[client]) begin
        fail($sformatf("client %0d freed while its re-install waits", client));
      end
      if (!binv[slot].busy) fail($sformatf("directed: slot %0d cleared while held", slot));
    end
    if (last_wake_cycle <= wakes_before) fail("directed: no other wake event during the WAIT");
    if (is_entry && !ack_entry[entry].acked) fail("directed: the entry's CompAck did not come");

    // The CLEARED, then the re-install again
    held_victim = -1;
    waited      = 0;
    while (binv[slot].busy && waited < 500) begin
      if (reinstall_presented(client)) begin
        fail($sformatf(
             "client %0d sent its re-install again before the CLEARED of slot %0d", client, slot));
      end
      @(posedge clk);
      #1;
      waited++;
    end
    cleared_cycle = binv[slot].cleared_cycle;
    resend_cycle  = -1;
    while (resend_cycle < 0 && cycle <= cleared_cycle + WaitResend) begin
      if (reinstall_presented(client)) resend_cycle = cycle;
      else begin
        @(posedge clk);
        #1;
      end
    end
    if (resend_cycle < 0) begin
      fail($sformatf(
           "client %0d did not send its re-install within %0d cycles of the CLEARED",
           client,
           WaitResend
           ));
    end else if (cleared_cycle > answer_cycle) begin
      cov_wait_case[case_index]++;
    end
  endtask

  task automatic directed_reinstall_wait();
    int slot;
    int entry;
    int waited;
    quiet_directed();
    ways_only = 1'b1;

    // Trackers, their snoops held until the WAIT so that their flows cannot
    // end first, with the slot held and with the CLEARED in flight
    for (int in_flight = 0; in_flight < 2; in_flight++) begin
      held_tracker = 3 + in_flight;
      issue_alloc(3 + in_flight, REQ_READ_UNIQUE, 10 + in_flight, PriorShOther);
      wait_lock(3 + in_flight);
      start_held_slot(8 + in_flight, 14 + in_flight, 5 + in_flight, slot);
      if (slot >= 0) begin
        wait_case(3 + in_flight, 12 + in_flight, 10 + in_flight, 16 + in_flight, 18 + in_flight,
                  slot, in_flight == 1, in_flight == 1 ? WaitInFlightTracker : WaitHeldTracker);
      end
      held_victim  = -1;
      held_tracker = -1;
      wait_reinstalled(3 + in_flight);
      wait_idle(4000);
    end

    // CompAck entries, the CompAck coming while the re-install waits
    for (int in_flight = 0; in_flight < 2; in_flight++) begin
      hold_entry_acks = 1'b1;
      issue_alloc(20 + in_flight, REQ_READ_SHARED, 20 + in_flight, PriorInv);
      waited = 0;
      entry  = -1;
      while (entry < 0 && waited < 300) begin
        @(posedge clk);
        waited++;
        if (rec[20+in_flight].handed && ack_entry[rec[20+in_flight].entry].held &&
            cycle > ack_entry[rec[20+in_flight].entry].lock_from + 1) begin
          entry = rec[20+in_flight].entry;
        end
      end
      #1;
      if (entry < 0 || trk_dir_lock[NUM_TRK+entry].loc.in_vic) begin
        fail("directed: no entry took the read on a way");
        hold_entry_acks = 1'b0;
        wait_idle(2000);
        continue;
      end
      start_held_slot(24 + in_flight, 24 + in_flight, 6 + in_flight, slot);
      if (slot >= 0) begin
        wait_case(NUM_TRK + entry, 26 + in_flight, 20 + in_flight, 28 + in_flight, 22 + in_flight,
                  slot, in_flight == 1, in_flight == 1 ? WaitInFlightEntry : WaitHeldEntry);
      end
      held_victim     = -1;
      hold_entry_acks = 1'b0;
      waited          = 0;
      while (ack_entry[entry].held && ack_entry[entry].lost_owed && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      #1;
      if (ack_entry[entry].held && ack_entry[entry].lost_owed) begin
        fail($sformatf("directed: entry %0d never re-installed after its WAIT", entry));
      end
      wait_idle(4000);
    end
    ways_only = 1'b0;
  endtask

  // Finish and watch of each tracker, read for directed timing only
  logic [NUM_TRK-1:0] dut_flow_finished;
  logic [NUM_TRK-1:0] dut_watch;

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_probe
    assign dut_flow_finished[index] = u_dut.gen_entry[index].u_entry.flow_finished;
    assign dut_watch[index]         = u_dut.gen_entry[index].u_entry.watch_q;
  end

  // A lost pulse in the last cycle of a visible lock and in each cycle of the
  // watch after a tracker or a CompAck entry hides it must bring a
  // re-install. A pulse in the cycle after the watch finds the line released.
  task automatic directed_lost_window();
    int waited;
    int entry;
    int reinstalls_before;
    int index;
    quiet_directed();
    ways_only = 1'b1;
    max_delay = 8;

    // Trackers: a ReadOnce keeps no CompAck, so it finishes by itself
    for (int offset = 0; offset <= LOST_WATCH + 1; offset++) begin
      index = 20 + offset;
      issue_alloc(index, REQ_READ_ONCE, 2 + offset, PriorShOther);
      wait_lock(index);
      waited = 0;
      while (!(dut_flow_finished[index] && !dut_watch[index]) && waited < 500) begin
        @(posedge clk);
        #1;
        waited++;
      end
      if (waited >= 500) begin
        fail($sformatf("directed: tracker %0d never finished its flow", index));
        wait_idle(4000);
        continue;
      end
      reinstalls_before = rec[index].reinstall_count;
      // The pulse is driven for the current cycle, the last with the lock visible
      repeat (offset) @(posedge clk);
      #1;
      drive_lost_on(index);
      if (offset <= LOST_WATCH) begin
        wait_reinstalled(index);
        if (rec[index].reinstall_count == reinstalls_before) begin
          fail(
              $sformatf(
              "directed: pulse %0d cycles after the finish of tracker %0d was missed", offset, index
              ));
        end else begin
          cov_watch_offsets[offset] = 1'b1;
        end
      end else begin
        @(posedge clk);
        #1;
        if (rec[index].reinstall_count != reinstalls_before || rec[index].busy) begin
          fail($sformatf("directed: tracker %0d still held its line after the watch", index));
        end else begin
          cov_watch_offsets[offset] = 1'b1;
        end
      end
      wait_idle(4000);
    end

    // CompAck entries: an entry finishes once its CompAck is matched
    for (int offset = 0; offset <= LOST_WATCH; offset++) begin
      index = 40 + offset;
      issue_alloc(index, REQ_READ_SHARED, 12 + offset, PriorInv);
      waited = 0;
      entry  = -1;
      while (waited < 500) begin
        @(posedge clk);
        #1;
        waited++;
        if (rec[index].entry >= 0 &&
            u_dut.u_handover.u_ack.finished[rec[index].entry] &&
            !u_dut.u_handover.u_ack.watch_q[rec[index].entry]) begin
          entry = rec[index].entry;
          break;
        end
      end
      if (entry < 0) begin
        fail($sformatf("directed: the CompAck entry of tracker %0d never finished", index));
        wait_idle(4000);
        continue;
      end
      if (!u_dut.u_handover.u_ack.watch_needed[entry]) begin
        wait_idle(4000);
        continue;
      end
      repeat (offset) @(posedge clk);
      #1;
      drive_lost_on(NUM_TRK + entry);
      repeat (2) @(posedge clk);
      #1;
      if (!ack_entry[entry].lost_owed && !ack_entry[entry].in_dir) begin
        fail($sformatf(
             "directed: pulse %0d cycles after the finish of entry %0d was missed", offset, entry));
      end else begin
        cov_entry_watch_offsets[offset] = 1'b1;
      end
      wait_idle(4000);
    end
    ways_only = 1'b0;
  endtask

  // A lost pulse on the first beat of CompData streamed from memory, between
  // the beats and on the last beat. On the first the tracker does not claim
  // and re-installs by itself, and afterwards its CompAck entry re-installs.
  task automatic directed_stream_loss();
    int waited;
    int index;
    int entry;
    quiet_directed();
    ways_only = 1'b1;
    max_delay = 8;
    beat_gap  = 3;
    for (int offset = 0; offset <= 3; offset++) begin
      index = 30 + offset;
      issue_alloc(index, REQ_READ_SHARED, 4 + offset, PriorInv);
      waited = 0;
      while (!(ar_beat_now && ar_beat_number == 0 && ar_beat_trk == index) && waited < 500) begin
        @(posedge clk);
        #1;
        waited++;
      end
      if (waited >= 500 || rec[index].to_buffer || !rec[index].lock_loc.valid ||
          rec[index].lock_loc.in_vic) begin
        fail($sformatf("directed: tracker %0d did not stream from a way", index));
        wait_idle(4000);
        continue;
      end
      repeat (offset) @(posedge clk);
      #1;
      drive_lost_on(index);
      repeat (2) @(posedge clk);
      #1;
      entry = rec[index].entry;
      if (offset == 0) begin
        if (rec[index].stream_entry >= 0) begin
          fail($sformatf("directed: tracker %0d claimed an entry on a lost first beat", index));
        end else begin
          wait_reinstalled(index);
          cov_stream_offsets[offset] = 1'b1;
        end
      end else if (rec[index].stream_entry < 0 || entry < 0) begin
        fail($sformatf("directed: tracker %0d did not claim an entry at its first beat", index));
      end else begin
        waited = 0;
        while (ack_entry[entry].lost_owed && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        #1;
        if (ack_entry[entry].lost_owed) begin
          fail($sformatf(
               "directed: CompAck entry %0d never re-installed a loss of beat %0d", entry, offset));
        end else begin
          cov_stream_offsets[offset] = 1'b1;
        end
      end
      wait_idle(4000);
    end
    beat_gap  = 0;
    ways_only = 1'b0;
  endtask

  // A purge of the set between the lookup and the loss: the re-install of a
  // tracker and of a CompAck entry must leave the purged core out
  task automatic directed_purge_reinstall();
    int       waited;
    int       entry;
    core_id_t core;
    quiet_directed();
    ways_only = 1'b1;
    max_delay = 8;

    // Tracker: a ReadShared of a line shared by another core
    issue_alloc(36, REQ_READ_SHARED, 8, PriorShOther);
    hold_entry_acks = 1'b1;
    wait_lock(36);
    core = pointer(rec[36].flow.next, 0);
    drive_purge_on(36, core);
    @(posedge clk);
    #1;
    drive_lost_on(36);
    waited = 0;
    while (rec[36].busy && rec[36].reinstall_count == 0 && !rec[36].handed && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    #1;
    if (rec[36].reinstall_count != 0 && !lists_core(rec[36].flow.next, core)) cov_purge_reinstall++;

    // CompAck entry: the same once the entry holds the line
    issue_alloc(37, REQ_READ_SHARED, 9, PriorShOther);
    waited = 0;
    entry  = -1;
    while (entry < 0 && waited < 300) begin
      @(posedge clk);
      waited++;
      if (rec[37].handed && ack_entry[rec[37].entry].held &&
          cycle > ack_entry[rec[37].entry].lock_from + 1) begin
        entry = rec[37].entry;
      end
    end
    #1;
    if (entry < 0 || trk_dir_lock[NUM_TRK+entry].loc.in_vic) begin
      fail("directed: no CompAck entry held a way for the purge case");
    end else begin
      core = pointer(ack_entry[entry].state, 0);
      drive_purge_on(NUM_TRK + entry, core);
      @(posedge clk);
      #1;
      drive_lost_on(NUM_TRK + entry);
      waited = 0;
      while (ack_entry[entry].lost_owed && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      #1;
      if (!ack_entry[entry].lost_owed && !lists_core(ack_entry[entry].state, core)) begin
        cov_purge_reinstall++;
      end
    end
    hold_entry_acks = 1'b0;
    wait_idle(4000);
    ways_only = 1'b0;
  endtask

  // An owner parked on the clear of its back-invalidation holds the kept
  // location from the CLEARED response. A loss of that way before its replay
  // is written needs no re-install, and the replay is placed elsewhere.
  task automatic directed_kept_lost();
    int waited;
    quiet_directed();
    for (int round = 0; round < 4 && cov_kept_lost == 0; round++) begin
      park_percent = 100;
      slot_first   = 1'b1;
      owners_only  = 1'b1;
      issue_alloc(38, REQ_READ_UNIQUE, 10 + round, PriorShOther);
      waited = 0;
      while (!(rec[38].reserved && cycle >= rec[38].lock_from && !rec[38].looked_up) &&
             rec[38].busy && waited < 3000) begin
        @(posedge clk);
        #1;
        waited++;
        if (rec[38].park_kind == ParkOwner) park_percent = 0;
      end
      park_percent = 0;
      slot_first   = 1'b0;
      owners_only  = 1'b0;
      if (rec[38].reserved && !rec[38].looked_up && trk_dir_lock[38].loc.valid &&
          !trk_dir_lock[38].loc.in_vic) begin
        drive_lost_on(38);
      end
      wait_idle(20000);
      if (rec[38].reinstall_count != 0) fail("directed: the owner re-installed a kept way");
    end
    if (cov_kept_lost == 0) fail("directed: no loss of a kept way before the replay");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    error_count      = 0;
    forced_victim    = -1;
    force_retry_park = 1'b0;
    cycle            = 0;
    idle_cycles      = 0;
    txn_counter      = 0;
    traffic_on       = 1'b0;
    in_reset         = 1'b1;
    alloc_percent    = 30;
    ready_percent    = 80;
    park_percent     = 3;
    max_delay        = 12;
    hold_entry_acks  = 1'b0;
    ways_only        = 1'b0;
    atomic_percent   = 0;
    lost_percent     = 0;
    owner_data_mode  = 0;
    forced_read_err  = ERR_OK;
    forced_write_err = ERR_OK;
    forced_result    = ForceNone;
    forced_slot      = 0;
    held_victim      = -1;
    held_tracker     = -1;
    beat_gap         = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "flows";
    void'($value$plusargs("trace=%d", trace_trk));
    for (int slot = 0; slot < RandomSlots; slot++) begin
      slot_line[slot] = line_t'({$urandom, $urandom});
    end
    // Two slots share a set, so their locks differ only by tag
    slot_line[1][SET_W-1:0] = slot_line[0][SET_W-1:0];
    for (int line = 0; line < VictimLines; line++) begin
      victim_line[line] = line_t'({$urandom, $urandom});
    end
    for (int slot = RandomSlots; slot < Slots; slot++) begin
      slot_line[slot] = line_t'({$urandom, $urandom});
    end
    clear_models();
    rst_n = 1'b0;
    quiet_inputs();
    repeat (4) @(posedge clk);
    apply_reset(2);

    case (test_name)
      "flows": begin
        zero_load_read();
        random_phases(RandomCycles);
        directed_behind_slot();
        directed_all_slots();
        directed_free_wake();
      end
      "mix": begin
        atomic_percent = 5;
        lost_percent   = 4;
        zero_load_read();
        random_phases(RandomCycles);
        directed_behind_slot();
        directed_all_slots();
        directed_free_wake();
      end
      "ack": begin
        directed_ack();
        random_phases(8000);
      end
      "atomic": begin
        directed_atomic();
        atomic_percent = 25;
        random_phases(8000);
      end
      "lost_window": begin
        directed_lost_window();
      end
      "stream_loss": begin
        directed_stream_loss();
      end
      "purge_reinstall": begin
        directed_purge_reinstall();
      end
      "kept_lost": begin
        directed_kept_lost();
      end
      "reinstall_wait": begin
        directed_reinstall_wait();
      end
      "reinstall": begin
        directed_reinstall();
        lost_percent = 20;
        random_phases(8000);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Drain
    owners_only   = 1'b0;
    traffic_on    = 1'b0;
    ready_percent = 100;
    park_percent  = 0;
    wait_idle(20000);
    repeat (20) @(posedge clk);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rec[index].busy)
        fail($sformatf("tracker %0d (%s) never released", index, rec[index].op.name()));
      if (!trk_req_free[index]) fail($sformatf("tracker %0d not free at the end", index));
    end
    if (trk_csr_active != 0) fail("active count is not zero at the end");
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv[slot].busy) fail($sformatf("slot %0d never cleared", slot));
      if (binv_dir_busy[slot]) fail($sformatf("slot %0d still busy at the end", slot));
    end
    for (int line = 0; line < NUM_DATBUF; line++) begin
      if (line_owner[line] >= 0) fail($sformatf("buffer line %0d still reserved", line));
    end

    // Coverage of the flow table and the races
    $display("released %0d requests", released_count);
    for (int op = 1; op < Ops; op++) begin
      string   line_text;
      req_op_e op_value;
      op_value  = req_op_e'(op);
      line_text = op_value.name();
      for (int kind = 0; kind < PriorKinds; kind++)
      line_text = {line_text, $sformatf(" %6d", cov_flow[op][kind])};
      $display("%s", line_text);
    end
    $display("forward dirty %0d, owner gone %0d, data to home %0d, WB clean %0d, WB dirty %0d",
             cov_fwd_dirty, cov_fwd_owner_gone, cov_data_to_home, cov_wb_clean, cov_wb_dirty);
    $display("CompAck before snoop done %0d, parks %0d, wakes %0d, kills %0d, unexpected %0d",
             cov_ack_before_snoop, cov_park, cov_wake, cov_kill, cov_unexp);
    $display("buffer full cycles %0d, arrival at a leaving head %0d", cov_buffer_full,
             cov_same_cycle);
    $display("PARK with a slot %0d, PARK without %0d, WAIT %0d, early wake %0d", cov_park_owner,
             cov_park_retry, cov_wait, cov_early_wake);
    $display("back-invalidations %0d, dirty writes %0d, behind a slot %0d, beside a chain %0d",
             cov_binv_done, cov_binv_dirty, cov_behind_slot, cov_side_slot);
    $display("cycles with two slots giving their lines up %0d, most slots busy %0d", cov_free_pair,
             cov_slot_peak);
    $display("hand-overs: Comp %0d, buffer CompData %0d, streamed CompData %0d", cov_handover_comp,
             cov_handover_send, cov_handover_stream);
    $display(
        "CompAcks to entries %0d, responses meeting a full table %0d, arrivals behind an entry %0d",
        cov_entry_ack, cov_table_full, cov_behind_entry);
    $display("atomics Store %0d Load %0d Swap %0d Compare %0d, snoop data %0d, reads %0d",
             cov_atomic[0], cov_atomic[1], cov_atomic[2], cov_atomic[3], cov_atomic_snoop_data,
             cov_atomic_read);
    $display("atomic read errors %0d, write errors %0d, requester snooped %0d",
             cov_atomic_read_err, cov_atomic_write_err, cov_atomic_requester_snooped);
    $display("lost: trackers %0d, entries %0d; re-install DONE %0d, PARK %0d, WAIT %0d, owner %0d",
             cov_lost_trk, cov_lost_entry, cov_reinstall_done, cov_reinstall_park,
             cov_reinstall_wait, cov_reinstall_owner);
    $display("CompAcks to an entry that owed a re-install %0d", cov_entry_ack_before_reinstall);
    check_coverage();
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
