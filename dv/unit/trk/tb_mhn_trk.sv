// ============================================================================
// tb_mhn_trk.sv : Flow, order and release test of mhn_trk
// ============================================================================

module tb_mhn_trk;

  import mhn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int Slots = 10;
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
  trk_lock_t                      trk_dir_lock          [NUM_LOCK];
  logic                           dir_binv_start_valid;
  dir_binv_start_t                dir_binv_start;
  logic            [NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                      binv_dir_pin          [NUM_BINV];
  logic                           trk_snp_job_valid;
  trk_snp_job_t                   trk_snp_job;
  logic                           snp_trk_job_ready;
  logic            [ SNP_JOB_W:0] snp_trk_free_jobs;
  logic                           snp_trk_done_valid;
  snp_trk_done_t                  snp_trk_done;
  logic                           trk_dat_alloc_valid;
  agent_t                         trk_dat_alloc_agent;
  // The atomic flow is not modelled here, so no atomic is issued and these
  // outputs must stay low, which the monitor checks
  logic                           lost_valid;
  dir_ecc_log_t                   lost;
  logic                           trk_dat_alloc_operand;
  logic                           trk_dat_amo_valid;
  trk_dat_amo_t                   trk_dat_amo;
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
      .dat_trk_rid           (dat_trk_rid),
      .dat_trk_rlast         (1'b0),
      .trk_dat_rhdr          (trk_dat_rhdr),
      .trk_dat_rdbid         (),
      .dat_trk_rbeat_valid   (1'b0),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_done_valid(1'b0),
      .dat_trk_amo_done_trk  ('0),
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
  } rec_t;

  rec_t  rec      [NUM_TRK];
  line_t slot_line[  Slots];
  int    chain    [  Slots] [$];

  // Model of each back-invalidation slot. A slot on a line of the tracker
  // pool records when it held that line, for the order of arrivals.
  typedef struct {
    bit     busy;
    bit     owner_valid;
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
  loc_t      lock_seen       [    NUM_TRK];

  // Delayed stimulus
  typedef struct {
    int       due;
    trk_idx_t trk;
    req_op_e  opcode;
    node_id_t src_id;
    line_t    line;
    bit       clear;
    int       slot;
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
    int due;
    int line;
  } drain_item_t;

  dir_op_t      dir_pipe             [         $];
  evt_item_t    evt_queue            [         $];
  done_item_t   done_queue           [         $];
  beat_item_t   beat_queue           [         $];
  b_item_t      b_queue              [         $];
  rsp_item_t    rsp_in_queue         [         $];
  drain_item_t  drain_queue          [         $];
  req_rsp_t     intake_queue         [         $];

  // Buffer lines: -1 free, -2 draining, else the owning tracker, or
  // NUM_TRK plus the owning slot
  int           line_owner           [NUM_DATBUF];
  int           line_pending         [NUM_DATBUF];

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

  // Coverage of the flow table and of the races
  int           cov_flow             [       Ops] [PriorKinds];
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

  // ==========================================================================
  // Flow table of the architecture
  // ==========================================================================

  function automatic core_id_t pointer(state_t state, int position);
    return state.sharers[position*CORE_W+:CORE_W];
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
    if (r.atomic) return r.rsp1_seen;
    if (!r.looked_up) return 1'b0;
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
    '{default: 0, op: REQ_READ_SHARED, bresp_err: ERR_OK, data_err: ERR_OK, behind_slot: -1}
    ;
  endfunction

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
      if (!rec[index].busy || rec[index].atomic) continue;
      if (slot_line[rec[index].slot] != line) continue;
      if (rec[index].looked_up || rec[index].in_dir || rec[index].reserved) return 1'b1;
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
      first = $urandom_range(Slots - 1);
      for (int offset = 0; offset < Slots; offset++) begin
        pool = (first + offset) % Slots;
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
    return 1'b0;
  endfunction

  // A lock drop or a CLEARED response in cycle when. Trackers whose lookup
  // was accepted before it may retry, and those whose lookup read the locks
  // before it must.
  function automatic void note_wake(int when);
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
  endfunction

  task automatic observe_wakes();
    for (int index = 0; index < NUM_TRK; index++) begin
      if (lock_seen[index].valid && trk_dir_lock[index].loc != lock_seen[index]) begin
        note_wake(cycle - 1);
      end
      lock_seen[index] = trk_dir_lock[index].loc;
    end
  endtask

  function automatic void queue_ack(int index);
    rsp_item_t item;
    if (!rec[index].flow.wait_comp_ack || rec[index].ack_queued) return;
    rec[index].ack_queued = 1'b1;
    item.due              = delay();
    item.unexpected       = 1'b0;
    item.flit             = '0;
    item.flit.tgt_id      = HomeId;
    item.flit.src_id      = rec[index].src;
    item.flit.txn_id      = rec[index].txn;
    item.flit.opcode      = RSP_COMP_ACK;
    item.flit.dbid        = dbid_t'(index);
    rsp_in_queue.push_back(item);
  endfunction

  function automatic void queue_event(int index, dat_evt_e kind, cstate_e resp, bit pass_dirty,
                                      bit fwded, resp_err_e err, int due);
    evt_item_t item;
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
    for (int index = 0; index < NUM_TRK; index++) begin
      rec[index]       = empty_rec();
      lock_seen[index] = '0;
    end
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
        end
        if (rec[index].buf_held) fail($sformatf("tracker %0d released holding a line", index));
        rec[index].busy = 1'b0;
        released_count++;
        idle_cycles = 0;
      end else if (rec[index].busy && may_release(index)) begin
        if (rec[index].ok_cycle < 0) rec[index].ok_cycle = cycle;
        else if (cycle - rec[index].ok_cycle > ReleaseLatency) begin
          fail($sformatf(
               "tracker %0d (%s) not released %0d cycles after its release point",
               index,
               rec[index].op.name(),
               ReleaseLatency
               ));
          rec[index].ok_cycle = cycle;
        end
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
      if (trk_dir_lock[index].loc !== expected) begin
        fail($sformatf(
             "lock of tracker %0d is %p, expected %p", index, trk_dir_lock[index].loc, expected));
      end else if (expected.valid && trk_dir_lock[index].set !== line_set(
              slot_line[rec[index].slot]
          )) begin
        fail($sformatf("lock set of tracker %0d is wrong", index));
      end
    end
    for (int index = NUM_TRK; index < NUM_LOCK; index++) begin
      if (trk_dir_lock[index].loc.valid !== 1'b0) begin
        fail($sformatf("CompAck lock %0d is valid", index));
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
    if (trk_dir_kill) begin
      for (int position = 0; position < dir_pipe.size(); position++) begin
        if (!dir_pipe[position].clear && dir_pipe[position].trk == last_accept_req.trk) begin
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
    index = trk_dir_req.trk;
    if (trk_dir_req.op != DIR_OP_LOOKUP) fail("directory operation other than a lookup or clear");
    if (rec[index].atomic) fail($sformatf("lookup of atomic tracker %0d", index));
    if (rec[index].in_dir) fail($sformatf("second lookup of tracker %0d in flight", index));
    if (rec[index].looked_up) fail($sformatf("lookup of tracker %0d after its flow began", index));
    if (trk_dir_req.replay != rec[index].parked) begin
      fail($sformatf("replay flag %b of tracker %0d", trk_dir_req.replay, index));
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
    dir_pipe.push_back(op);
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
        trk_dir_req.owner_valid != binv[slot].owner_valid || trk_dir_req.replay ||
        (binv[slot].owner_valid && trk_dir_req.trk != trk_idx_t'(binv[slot].owner))) begin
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
    index = op.trk;
    if (op.opcode != rec[index].op || op.src_id != rec[index].src ||
        op.line != slot_line[rec[index].slot]) begin
      fail($sformatf("lookup fields of tracker %0d are wrong", index));
    end
    rec[index].in_dir = 1'b0;
    response          = '0;
    response.trk      = op.trk;
    slot              = busy_slot_of(op.line);

    if (slot >= 0) begin
      response.result         = DIR_RES_WAIT;
      response.slot           = binv_idx_t'(slot);
      rec[index].parked       = 1'b1;
      rec[index].park_kind    = ParkWait;
      rec[index].wait_slot    = slot;
      rec[index].wake_allowed = (binv[slot].cleared_cycle >= rec[index].accept_cycle);
      rec[index].woken        = 1'b0;
      cov_wait++;
    end else if (!rec[index].reserved && ($urandom_range(99) < park_percent)) begin
      slot = pick_free_slot();
      pool = pick_victim(line);
      slot_path = ($urandom_range(2) != 0) || (forced_victim >= 0) || slot_first;
      if (slot >= 0 && pool != -2 && slot_path && !force_retry_park) begin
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
      end else if (wake_coming(index) || force_retry_park) begin
        response.result      = DIR_RES_PARK;
        rec[index].parked    = 1'b1;
        rec[index].park_kind = ParkRetry;
        if (rec[index].wake_allowed) cov_early_wake++;
        if (rec[index].woken) rec[index].wake_cycle = cycle + 1;
        cov_park_retry++;
      end
      if (response.result == DIR_RES_PARK) cov_park++;
    end

    if (!rec[index].parked) begin
      rec[index].looked_up = 1'b1;
      rec[index].prior = make_prior(rec[index].prior_kind, rec[index].src);
      rec[index].flow = expected_flow(rec[index].op, rec[index].prior, rec[index].src);
      if (rec[index].reserved) begin
        rec[index].loc = rec[index].lock_loc;
      end else begin
        rec[index].loc.valid  = ($urandom_range(7) != 0);
        rec[index].loc.in_vic = $urandom_range(1);
        rec[index].loc.index  = $urandom_range(NUM_WAYS - 1);
      end
      // I/O writes leave the line INV, and so do some other updates
      if (!rec[index].loc.valid || rec[index].op inside {REQ_WRITE_UNIQUE_FULL,
                                                         REQ_WRITE_UNIQUE_PTL}) begin
        rec[index].loc = '0;
      end
      rec[index].done_cycle = cycle + 1;
      rec[index].lock_prev = rec[index].lock_loc;
      rec[index].lock_loc = rec[index].loc;
      rec[index].lock_from = cycle + 2;
      rec[index].reserved = 1'b0;
      rec[index].has_snoop = (rec[index].flow.snp_tgt != TGT_NONE);
      rec[index].to_buffer = read_to_buffer(rec[index].flow);
      rec[index].needs_buf  = rec[index].flow.snp_owner_data || rec[index].flow.data_from_req ||
          rec[index].to_buffer;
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
    dir_trk_rsp_valid <= 1'b1;
    dir_trk_rsp       <= response;
    owner = binv[slot].owner;
    if (binv[slot].owner_valid) begin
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
    if (rec[index].flow.snp_owner_data && !rec[index].buf_held) begin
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
        item.data  = (roll < 70);
        item.dirty = item.data && ($urandom_range(3) == 0);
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
      if (line_owner[line] != -1) fail($sformatf("line %0d given while not free", line));
      line_owner[line]    = NUM_TRK + slot;
      binv[slot].buf_held = 1'b1;
      binv[slot].buf_used = 1'b1;
      binv[slot].buf_line = line;
      return;
    end
    index = agent_trk(trk_dat_alloc_agent);
    if (!rec[index].busy || !rec[index].looked_up || !rec[index].needs_buf ||
        rec[index].buf_used) begin
      fail($sformatf("buffer line for tracker %0d that needs none", index));
      return;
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

  task automatic check_send();
    int index;
    if (!(trk_dat_send_valid && dat_trk_send_ready)) return;
    index = -1;
    for (int candidate = 0; candidate < NUM_TRK; candidate++) begin
      if (dbid_t'(candidate) == trk_dat_send.dbid) index = candidate;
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
    rec[index].buf_held  = 1'b0;
    rec[index].delivered = 1'b1;
    give_up_line(rec[index].buf_line);
    queue_ack(index);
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
    int index;
    if (!ar_beat_now) return;
    index = ar_beat_trk;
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
    index = rsp_out_flit.dbid;
    if (index >= NUM_TRK || !rec[index].busy) begin
      fail($sformatf("RSP out %s for no tracker", rsp_out_flit.opcode.name()));
      return;
    end
    resp = ST_I;
    err  = ERR_OK;
    if (rec[index].atomic) begin
      opcode = RSP_COMP;
      err    = ERR_NDERR;
      if (rec[index].rsp1_seen) fail("second Comp of a refused atomic");
      if (chain[rec[index].slot].size() == 0 || chain[rec[index].slot][0] != index) begin
        fail($sformatf("atomic tracker %0d answered before it became head", index));
      end
      rec[index].rsp1_seen = 1'b1;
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

  task automatic drive_snoop();
    int chosen;
    snp_trk_job_ready  <= ($urandom_range(99) < ready_percent);
    snp_trk_free_jobs  <= (SNP_JOB_W + 1)'(NUM_SNP_JOBS - jobs_active);
    snp_trk_done_valid <= 1'b0;
    chosen = -1;
    for (int position = 0; position < done_queue.size(); position++) begin
      if (done_queue[position].due <= cycle && (!done_queue[position].data || data_sent(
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
        item.due  = cycle + $urandom_range(1, 3);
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
        rec[item.flit.dbid].ack_sent = 1'b1;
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
    issue_alloc(index, pick_op(), $urandom_range(Slots - 1), $urandom_range(PriorKinds - 1));
  endtask

  function automatic req_op_e pick_op();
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
    if (op_is_io(op) && !op_is_atomic(op))
      source = node_id_t'($urandom_range(NUM_CORES, NUM_REQ - 1));
    else source = node_id_t'($urandom_range(NUM_CORES - 1));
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
    txn_counter++;
    req_trk_alloc.valid  <= 1'b1;
    req_trk_alloc.trk    <= trk_idx_t'(index);
    req_trk_alloc.opcode <= op;
    req_trk_alloc.src_id <= source;
    req_trk_alloc.txn_id <= rec[index].txn;
    req_trk_alloc.line   <= slot_line[slot];
    req_trk_alloc.offset <= '0;
    req_trk_alloc.size   <= '0;
    req_trk_alloc.amo_op <= AMO_ADD;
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

  bit alloc_now;
  trk_idx_t alloc_now_trk;

  always @(posedge clk) begin
    cycle++;
    idle_cycles++;
    if (rst_n && (trk_dat_amo_valid !== 1'b0 ||
                  (trk_dat_alloc_valid && trk_dat_alloc_operand !== 1'b0))) begin
      fail("atomic run or operand line with no atomic issued");
    end
    if (idle_cycles > WatchdogLimit) begin
      $fatal(1, "watchdog: no allocation or release for %0d cycles", WatchdogLimit);
    end
    if (!rst_n || in_reset) begin
      // Inputs stay quiet in reset
    end else begin
      alloc_now     = req_trk_alloc.valid;
      alloc_now_trk = req_trk_alloc.trk;

      // Observe the cycle that ends here
      observe_wakes();
      check_slots();
      observe_cleared();
      check_releases();
      settle_alloc();
      settle_lookup();
      check_locks();
      check_dir_request();
      check_wakes();
      check_fast_read();
      check_snoop_job();
      check_buffer_alloc();
      check_beat();
      check_send();
      check_free();
      check_read();
      check_write();
      check_rsp_out();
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
    // No entry is lost here; re-install is not modelled by this testbench
    lost_valid           <= 1'b0;
    lost                 <= '0;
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
      if (!busy && dir_pipe.size() == 0) break;
      @(posedge clk);
      waited++;
    end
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

  // This testbench checks the trackers with the tracker index as DBID, so no
  // CompAck entry is ever offered. The table has its own testbench, and the
  // hand-over is covered by the top-level tests.
  initial force u_dut.u_ack.offer_valid_q = 1'b0;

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
          issue_alloc(index, REQ_READ_SHARED, index % Slots, PriorInv);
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
    for (int slot = 0; slot < Slots; slot++) begin
      slot_line[slot] = line_t'({$urandom, $urandom});
    end
    // Two slots share a set, so their locks differ only by tag
    slot_line[1][SET_W-1:0] = slot_line[0][SET_W-1:0];
    for (int line = 0; line < VictimLines; line++) begin
      victim_line[line] = line_t'({$urandom, $urandom});
    end
    clear_models();
    rst_n = 1'b0;
    quiet_inputs();
    repeat (4) @(posedge clk);
    apply_reset(2);

    zero_load_read();

    // Random traffic in phases
    for (int phase = 0; phase * 1000 < RandomCycles; phase++) begin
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
      max_delay  = $urandom_range(2, 40);
      traffic_on = 1'b1;
      if (phase * 1000 == ResetCycle) begin
        // Reset in mid-traffic, then an allocation in the first cycle after it
        apply_reset(3);
        issue_alloc(7, REQ_READ_UNIQUE, 2, PriorShOther);
      end
      repeat (1000) @(posedge clk);
    end

    directed_behind_slot();
    directed_all_slots();
    directed_free_wake();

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
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
