// ============================================================================
// tb_mhn_trk.sv : Flow, order and release test of mhn_trk
// ============================================================================

module tb_mhn_trk;

  import mhn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int Slots = 6;
  localparam int RandomCycles = 40000;
  localparam int ResetCycle = 22000;
  localparam int WatchdogLimit = 3000;
  localparam int ReleaseLatency = 10;
  localparam int PriorKinds = 6;
  localparam int Ops = 14;
  localparam node_id_t HomeId = node_id_t'(7'd97);
  localparam int DirLatency = 4;
  localparam int FreePercent = 40;
  localparam int RetryIdleLimit = 2;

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

  logic                          clk;
  logic                          rst_n;
  req_trk_alloc_t                req_trk_alloc;
  logic           [ NUM_TRK-1:0] trk_req_free;
  logic                          req_trk_rsp_valid;
  req_rsp_t                      req_trk_rsp;
  logic                          trk_req_rsp_ready;
  logic                          rsp_out_valid;
  logic                          rsp_out_ready;
  rsp_flit_t                     rsp_out_flit;
  logic                          rsp_in_valid;
  logic                          rsp_in_ready;
  rsp_flit_t                     rsp_in_flit;
  logic                          trk_dir_req_valid;
  trk_dir_req_t                  trk_dir_req;
  logic                          dir_trk_req_ready;
  logic                          trk_dir_kill;
  logic                          dir_trk_rsp_valid;
  dir_trk_rsp_t                  dir_trk_rsp;
  trk_lock_t                     trk_dir_lock        [NUM_TRK];
  logic                          trk_snp_job_valid;
  trk_snp_job_t                  trk_snp_job;
  logic                          snp_trk_job_ready;
  logic           [ SNP_JOB_W:0] snp_trk_free_jobs;
  logic                          snp_trk_done_valid;
  snp_trk_done_t                 snp_trk_done;
  logic                          trk_dat_alloc_valid;
  trk_idx_t                      trk_dat_alloc_trk;
  logic                          dat_trk_alloc_ready;
  logic           [DATBUF_W-1:0] dat_trk_alloc_line;
  logic                          trk_dat_send_valid;
  trk_dat_send_t                 trk_dat_send;
  logic                          dat_trk_send_ready;
  logic                          trk_dat_free_valid;
  logic           [DATBUF_W-1:0] trk_dat_free_line;
  logic                          dat_trk_evt_valid;
  dat_trk_evt_t                  dat_trk_evt;
  trk_idx_t                      dat_trk_rid;
  trk_dat_rhdr_t                 trk_dat_rhdr;
  logic                          trk_axi_ar_valid;
  trk_axi_ar_t                   trk_axi_ar;
  logic                          axi_trk_ar_ready;
  logic                          trk_axi_aw_valid;
  trk_axi_aw_t                   trk_axi_aw;
  logic                          axi_trk_aw_ready;
  logic                          axi_trk_b_valid;
  axi_trk_b_t                    axi_trk_b;
  logic                          trk_csr_unexp_valid;
  unexp_log_t                    trk_csr_unexp;
  logic           [     TRK_W:0] trk_csr_active;

  mhn_trk u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .strap_node_id      (HomeId),
      .req_trk_alloc      (req_trk_alloc),
      .trk_req_free       (trk_req_free),
      .req_trk_rsp_valid  (req_trk_rsp_valid),
      .req_trk_rsp        (req_trk_rsp),
      .trk_req_rsp_ready  (trk_req_rsp_ready),
      .rsp_out_valid      (rsp_out_valid),
      .rsp_out_ready      (rsp_out_ready),
      .rsp_out_flit       (rsp_out_flit),
      .rsp_in_valid       (rsp_in_valid),
      .rsp_in_ready       (rsp_in_ready),
      .rsp_in_flit        (rsp_in_flit),
      .trk_dir_req_valid  (trk_dir_req_valid),
      .trk_dir_req        (trk_dir_req),
      .dir_trk_req_ready  (dir_trk_req_ready),
      .trk_dir_kill       (trk_dir_kill),
      .dir_trk_rsp_valid  (dir_trk_rsp_valid),
      .dir_trk_rsp        (dir_trk_rsp),
      .trk_dir_lock       (trk_dir_lock),
      .trk_snp_job_valid  (trk_snp_job_valid),
      .trk_snp_job        (trk_snp_job),
      .snp_trk_job_ready  (snp_trk_job_ready),
      .snp_trk_free_jobs  (snp_trk_free_jobs),
      .snp_trk_done_valid (snp_trk_done_valid),
      .snp_trk_done       (snp_trk_done),
      .trk_dat_alloc_valid(trk_dat_alloc_valid),
      .trk_dat_alloc_trk  (trk_dat_alloc_trk),
      .dat_trk_alloc_ready(dat_trk_alloc_ready),
      .dat_trk_alloc_line (dat_trk_alloc_line),
      .trk_dat_send_valid (trk_dat_send_valid),
      .trk_dat_send       (trk_dat_send),
      .dat_trk_send_ready (dat_trk_send_ready),
      .trk_dat_free_valid (trk_dat_free_valid),
      .trk_dat_free_line  (trk_dat_free_line),
      .dat_trk_evt_valid  (dat_trk_evt_valid),
      .dat_trk_evt        (dat_trk_evt),
      .dat_trk_rid        (dat_trk_rid),
      .trk_dat_rhdr       (trk_dat_rhdr),
      .trk_axi_ar_valid   (trk_axi_ar_valid),
      .trk_axi_ar         (trk_axi_ar),
      .axi_trk_ar_ready   (axi_trk_ar_ready),
      .trk_axi_aw_valid   (trk_axi_aw_valid),
      .trk_axi_aw         (trk_axi_aw),
      .axi_trk_aw_ready   (axi_trk_aw_ready),
      .axi_trk_b_valid    (axi_trk_b_valid),
      .axi_trk_b          (axi_trk_b),
      .trk_csr_unexp_valid(trk_csr_unexp_valid),
      .trk_csr_unexp      (trk_csr_unexp),
      .trk_csr_active     (trk_csr_active)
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
    bit          woken;
    int          wake_cycle;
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

  // Delayed stimulus
  typedef struct {
    int       due;
    trk_idx_t trk;
    req_op_e  opcode;
    node_id_t src_id;
    line_t    line;
  } dir_op_t;

  typedef struct {
    int           due;
    dat_trk_evt_t evt;
  } evt_item_t;

  typedef struct {
    int       due;
    trk_idx_t trk;
    bit       fwded;
    bit       data;
    bit       dirty;
  } done_item_t;

  typedef struct {
    int       due;
    trk_idx_t trk;
    int       beat;
  } beat_item_t;

  typedef struct {
    int        due;
    trk_idx_t  trk;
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

  // Buffer lines: -1 free, -2 draining, else the owning tracker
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
    return '{default: 0, op: REQ_READ_SHARED, bresp_err: ERR_OK, data_err: ERR_OK};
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

  // A tracker of the set that still looks up, held back by no park. A
  // tracker not yet in its chain does not count, because it may join behind
  // the parked one.
  function automatic bit can_wake(int index, set_idx_t set, int parking);
    int slot;
    if (index == parking || !rec[index].busy || rec[index].atomic) return 1'b0;
    if (rec[index].looked_up || rec[index].parked || set_of(index) != set) return 1'b0;
    slot = rec[index].slot;
    foreach (chain[slot][position]) begin
      if (chain[slot][position] == index) return 1'b1;
      if (chain[slot][position] == parking || rec[chain[slot][position]].parked) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic bit has_waker(set_idx_t set, int parking);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (can_wake(index, set, parking)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit set_waits(set_idx_t set);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rec[index].busy && rec[index].parked && !rec[index].woken && set_of(index) == set) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A response that leaves a hit line without a way wakes the set in the next cycle
  function automatic void wake_set(set_idx_t set, int response_cycle);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (rec[index].busy && rec[index].parked && !rec[index].woken && set_of(index) == set) begin
        rec[index].woken      = 1'b1;
        rec[index].wake_cycle = response_cycle;
        rec[index].idle_ports = 0;
        rec[index].lost_ports = 0;
        cov_wake++;
      end
    end
  endfunction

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
    item.due            = due;
    item.evt.trk        = trk_idx_t'(index);
    item.evt.kind       = kind;
    item.evt.resp       = resp;
    item.evt.pass_dirty = pass_dirty;
    item.evt.fwded      = fwded;
    item.evt.err        = err;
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
    for (int slot = 0; slot < Slots; slot++) chain[slot].delete();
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

  task automatic check_locks();
    loc_t expected;
    for (int index = 0; index < NUM_TRK; index++) begin
      expected = '0;
      if (rec[index].busy && rec[index].looked_up && cycle > rec[index].done_cycle) begin
        expected = rec[index].loc;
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
        if (dir_pipe[position].trk == last_accept_req.trk) begin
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
  endtask

  task automatic check_dir_request();
    dir_op_t op;
    int      index;
    if (!(trk_dir_req_valid && dir_trk_req_ready)) return;
    index = trk_dir_req.trk;
    if (trk_dir_req.op != DIR_OP_LOOKUP) fail("directory operation other than a lookup");
    if (rec[index].atomic) fail($sformatf("lookup of atomic tracker %0d", index));
    if (rec[index].in_dir) fail($sformatf("second lookup of tracker %0d in flight", index));
    if (rec[index].looked_up) fail($sformatf("lookup of tracker %0d after its flow began", index));
    if (trk_dir_req.replay != rec[index].parked) begin
      fail($sformatf("replay flag %b of tracker %0d", trk_dir_req.replay, index));
    end
    if (rec[index].parked && !rec[index].woken) begin
      fail($sformatf("parked tracker %0d retried with no freed way in its set", index));
    end else if (rec[index].parked && cycle < rec[index].wake_cycle + 2) begin
      fail($sformatf("parked tracker %0d retried before its wake", index));
    end
    last_accept       = 1'b1;
    last_accept_req   = trk_dir_req;
    last_accept_fast  = (rec[index].alloc_cycle == cycle);
    rec[index].in_dir = 1'b1;
    rec[index].parked = 1'b0;
    rec[index].woken  = 1'b0;
    op.due            = cycle + DirLatency;
    op.trk            = trk_dir_req.trk;
    op.opcode         = trk_dir_req.opcode;
    op.src_id         = trk_dir_req.src_id;
    op.line           = trk_dir_req.line;
    dir_pipe.push_back(op);
  endtask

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
          cycle < rec[index].wake_cycle + 2) begin
        continue;
      end
      if (port_idle) rec[index].idle_ports++;
      if (port_taken) rec[index].lost_ports++;
      if (rec[index].idle_ports > RetryIdleLimit || rec[index].lost_ports > NUM_TRK) begin
        fail($sformatf(
             "parked tracker %0d not retried after the freed way of cycle %0d",
             index,
             rec[index].wake_cycle
             ));
        rec[index].idle_ports = 0;
        rec[index].lost_ports = 0;
      end
    end
  endtask

  // Request fields are checked when the response is made, because an
  // allocation of this cycle is recorded after the port
  task automatic drive_dir_response();
    dir_op_t      op;
    dir_trk_rsp_t response;
    int           index;
    bit           park;
    bit           free_way;
    int           roll;
    set_idx_t     set;
    dir_trk_rsp_valid <= 1'b0;
    dir_trk_rsp       <= '0;
    if (dir_pipe.size() == 0 || dir_pipe[0].due != cycle + 1) return;
    op = dir_pipe.pop_front();
    index = op.trk;
    if (op.opcode != rec[index].op || op.src_id != rec[index].src ||
        op.line != slot_line[rec[index].slot]) begin
      fail($sformatf("lookup fields of tracker %0d are wrong", index));
    end
    rec[index].in_dir = 1'b0;
    set               = set_of(index);
    park              = ($urandom_range(99) < park_percent) && has_waker(set, index);
    response          = '0;
    response.trk      = op.trk;
    if (park) begin
      response.result       = ($urandom_range(3) == 0) ? DIR_RES_WAIT : DIR_RES_PARK;
      rec[index].parked     = 1'b1;
      rec[index].park_cycle = cycle + 1;
      cov_park++;
    end else begin
      // A parked tracker of the set needs a freed way, always from its last waker
      rec[index].looked_up = 1'b1;
      free_way = 1'b0;
      if (set_waits(set)) begin
        free_way = !has_waker(set, -1) || ($urandom_range(99) < FreePercent);
      end
      if (free_way && rec[index].prior_kind == PriorInv) begin
        roll = $urandom_range(2);
        if (roll == 0) rec[index].prior_kind = PriorShOther;
        else if (roll == 1) rec[index].prior_kind = PriorExOther;
        else rec[index].prior_kind = PriorCoarse;
      end
      rec[index].prior = make_prior(rec[index].prior_kind, rec[index].src);
      rec[index].flow = expected_flow(rec[index].op, rec[index].prior, rec[index].src);
      rec[index].loc.valid = ($urandom_range(7) != 0);
      rec[index].loc.in_vic = $urandom_range(1);
      rec[index].loc.index = $urandom_range(NUM_WAYS - 1);
      if (!rec[index].loc.valid || free_way) rec[index].loc = '0;
      rec[index].done_cycle = cycle + 1;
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
      if (response.hit && !response.loc.valid) wake_set(set, cycle + 1);
    end
    dir_trk_rsp_valid <= 1'b1;
    dir_trk_rsp       <= response;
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
    index = trk_snp_job.trk;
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
    item.trk   = trk_idx_t'(index);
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

  // ==========================================================================
  // Data buffer
  // ==========================================================================

  task automatic check_buffer_alloc();
    int index;
    int line;
    if (!(trk_dat_alloc_valid && dat_trk_alloc_ready)) return;
    index = trk_dat_alloc_trk;
    line  = dat_trk_alloc_line;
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
    index = trk_axi_aw.trk;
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
      item.trk = trk_axi_aw.trk;
      item.err = ($urandom_range(9) == 0) ? ERR_DERR : ERR_OK;
      item.due = delay() + 4;
      b_queue.push_back(item);
    end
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
      if (done_queue[position].due <= cycle &&
          (!done_queue[position].data || rec[done_queue[position].trk].snp_data_sent)) begin
        chosen = position;
        break;
      end
    end
    if (chosen >= 0) begin
      done_item_t item;
      int         index;
      item  = done_queue[chosen];
      index = item.trk;
      done_queue.delete(chosen);
      snp_trk_done_valid       <= 1'b1;
      snp_trk_done.trk         <= item.trk;
      snp_trk_done.any_fwded   <= item.fwded;
      snp_trk_done.any_data    <= item.data;
      snp_trk_done.any_dirty   <= item.dirty;
      snp_trk_done.owner_final <= ST_I;
      if (rec[index].ack_sent) cov_ack_before_snoop++;
      rec[index].snp_done = 1'b1;
      rec[index].fwded    = item.fwded;
      rec[index].snp_data = item.data;
      jobs_active--;
    end
  endtask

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
      evt   = evt_queue[chosen].evt;
      index = evt.trk;
      evt_queue.delete(chosen);
      if (!rec[index].buf_held) fail($sformatf("data for tracker %0d with no line", index));
      dat_trk_evt_valid <= 1'b1;
      dat_trk_evt       <= evt;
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
        axi_trk_b.trk   <= b_queue[position].trk;
        axi_trk_b.err   <= b_queue[position].err;
        rec[b_queue[position].trk].bresp_done = 1'b1;
        rec[b_queue[position].trk].bresp_err  = b_queue[position].err;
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
      18:             return REQ_ATOMIC_LOAD;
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
    if (idle_cycles > WatchdogLimit) begin
      $fatal(1, "watchdog: no allocation or release for %0d cycles", WatchdogLimit);
    end
    if (!rst_n || in_reset) begin
      // Inputs stay quiet in reset
    end else begin
      alloc_now     = req_trk_alloc.valid;
      alloc_now_trk = req_trk_alloc.trk;

      // Observe the cycle that ends here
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
    req_trk_alloc       <= '0;
    req_trk_rsp_valid   <= 1'b0;
    req_trk_rsp         <= '0;
    rsp_out_ready       <= 1'b0;
    rsp_in_valid        <= 1'b0;
    rsp_in_flit         <= '0;
    dir_trk_req_ready   <= 1'b0;
    dir_trk_rsp_valid   <= 1'b0;
    dir_trk_rsp         <= '0;
    snp_trk_job_ready   <= 1'b0;
    snp_trk_free_jobs   <= '0;
    snp_trk_done_valid  <= 1'b0;
    snp_trk_done        <= '0;
    dat_trk_alloc_ready <= 1'b0;
    dat_trk_alloc_line  <= '0;
    dat_trk_send_ready  <= 1'b0;
    dat_trk_evt_valid   <= 1'b0;
    dat_trk_evt         <= '0;
    dat_trk_rid         <= '0;
    axi_trk_ar_ready    <= 1'b0;
    axi_trk_aw_ready    <= 1'b0;
    axi_trk_b_valid     <= 1'b0;
    axi_trk_b           <= '0;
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

  initial begin
    error_count   = 0;
    cycle         = 0;
    idle_cycles   = 0;
    txn_counter   = 0;
    traffic_on    = 1'b0;
    in_reset      = 1'b1;
    alloc_percent = 30;
    ready_percent = 80;
    park_percent  = 3;
    max_delay     = 12;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_line[slot] = line_t'({$urandom, $urandom});
    end
    // Two slots share a set, so their locks differ only by tag
    slot_line[1][SET_W-1:0] = slot_line[0][SET_W-1:0];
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
      max_delay     = $urandom_range(2, 40);
      traffic_on    = 1'b1;
      if (phase * 1000 == ResetCycle) begin
        // Reset in mid-traffic, then an allocation in the first cycle after it
        apply_reset(3);
        issue_alloc(7, REQ_READ_UNIQUE, 2, PriorShOther);
      end
      repeat (1000) @(posedge clk);
    end

    // Drain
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
    for (int op = 1; op <= 9; op++) begin
      for (int kind = 0; kind < PriorKinds; kind++) begin
        if (op >= 7 && (kind == PriorShListed || kind == PriorExOwn)) continue;
        if (cov_flow[op][kind] == 0)
          fail($sformatf("flow of opcode %0d with prior kind %0d never ran", op, kind));
      end
    end
    if (cov_fwd_dirty == 0 || cov_fwd_owner_gone == 0 || cov_data_to_home == 0 ||
        cov_wb_clean == 0 || cov_wb_dirty == 0 || cov_ack_before_snoop == 0 || cov_park == 0 ||
        cov_kill == 0 || cov_unexp == 0 || cov_buffer_full == 0) begin
      fail("a race or corner case was not reached");
    end
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
