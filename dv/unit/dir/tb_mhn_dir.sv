// ============================================================================
// tb_mhn_dir.sv : Unit test of the directory and victim directory
// ============================================================================

module tb_mhn_dir;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_csr_regs_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int ClockHalf = 5;
  localparam int WatchdogCycles = 3000;
  localparam int FastLatency = 4;
  localparam int CodedW = ENTRY_W;
  localparam int HammingW = ECC_W - 1;
  localparam int RowCheckDelay = 4;
  localparam int ClaimWindow = 12;
  localparam int PurgeShare = 4;

  // Tracker states of the testbench
  localparam int TrkIdle = 0;
  localparam int TrkWaiting = 1;
  localparam int TrkInflight = 2;
  localparam int TrkLocked = 3;
  localparam int TrkParkOwner = 4;
  localparam int TrkParkWake = 5;
  localparam int TrkWaitSlot = 6;

  // Last result seen by a tracker
  localparam int ResNone = 0;
  localparam int ResDone = 1;
  localparam int ResPark = 2;
  localparam int ResWait = 3;
  localparam int ResCleared = 4;
  localparam int ResParkOwner = 5;

  // Injected fault kinds
  localparam int FaultSingle = 1;
  localparam int FaultDouble = 2;
  localparam int FaultReserved = 3;

  // Re-install stages of a testbench CompAck entry
  localparam int AckIdle = 0;
  localparam int AckWant = 1;
  localparam int AckInflight = 2;
  localparam int AckOwner = 3;

  // Victim entry states of the model
  localparam int VicFree = 0;
  localparam int VicValid = 1;
  localparam int VicDraining = 2;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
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
  logic                           csr_dir_victim_enable;
  logic                           dir_csr_scrub_done;
  logic                           dir_csr_ecc_valid;
  dir_ecc_log_t                   dir_csr_ecc;
  logic                           dir_csr_vic_hit;
  logic                           dir_csr_binv_ovf;
  logic                           dir_csr_binv_other;
  logic                           dir_trk_lost_valid;
  dir_ecc_log_t                   dir_trk_lost;
  logic                           csr_dir_purge_valid;
  set_idx_t                       csr_dir_purge_set;
  core_id_t                       csr_dir_purge_core;
  logic                           dir_csr_purge_ready;
  logic                           dir_csr_purge_done;
  retire_mask_t                   dir_csr_retire_valid;
  dir_ecc_log_t                   dir_csr_retire        [NUM_RETIRE];
  logic                           dir_csr_retire_ovf;
  retire_mask_t                   csr_dir_retire_free;

  // Registers, for the purge walker and its status
  logic                           apb_psel;
  logic                           apb_penable;
  logic                           apb_pwrite;
  logic            [APB_ADDR_W-1:0] apb_paddr;
  logic            [APB_DATA_W-1:0] apb_pwdata;
  logic            [APB_DATA_W/8-1:0] apb_pstrb;
  logic                           apb_pready;
  logic            [APB_DATA_W-1:0] apb_prdata;
  logic                           apb_pslverr;
  logic                           irq_err;
  logic                           csr_req_open;
  logic            [NUM_CORES-1:0] csr_offline_mask;
  logic                           csr_victim_enable_reg;

  mhn_dir u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp          (dir_trk_rsp),
      .trk_dir_lock         (trk_dir_lock),
      .dir_binv_start_valid (dir_binv_start_valid),
      .dir_binv_start       (dir_binv_start),
      .binv_dir_busy        (binv_dir_busy),
      .binv_dir_pin         (binv_dir_pin),
      .csr_dir_victim_enable(csr_dir_victim_enable),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (dir_csr_ecc_valid),
      .dir_csr_ecc          (dir_csr_ecc),
      .dir_csr_vic_hit      (dir_csr_vic_hit),
      .dir_csr_binv_ovf     (dir_csr_binv_ovf),
      .dir_csr_binv_other   (dir_csr_binv_other),
      .dir_trk_lost_valid   (dir_trk_lost_valid),
      .dir_trk_lost         (dir_trk_lost),
      .csr_dir_purge_valid  (csr_dir_purge_valid),
      .csr_dir_purge_set    (csr_dir_purge_set),
      .csr_dir_purge_core   (csr_dir_purge_core),
      .dir_csr_purge_ready  (dir_csr_purge_ready),
      .dir_csr_purge_done   (dir_csr_purge_done),
      .dir_csr_retire_valid (dir_csr_retire_valid),
      .dir_csr_retire       (dir_csr_retire),
      .dir_csr_retire_ovf   (dir_csr_retire_ovf),
      .csr_dir_retire_free  (csr_dir_retire_free)
  );

  // The victim enable of the registers is left unused, because the testbench
  // drives the directory's own input and changes it in any cycle
  mhn_csr u_csr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .strap_slice_idx      ('0),
      .strap_node_id        ('0),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (3'b000),
      .apb_pready           (apb_pready),
      .apb_prdata           (apb_prdata),
      .apb_pslverr          (apb_pslverr),
      .irq_err              (irq_err),
      .csr_req_open         (csr_req_open),
      .csr_offline_mask     (csr_offline_mask),
      .csr_dir_victim_enable(csr_victim_enable_reg),
      .req_csr_accept       (1'b0),
      .req_csr_retry        (1'b0),
      .req_csr_err_valid    (1'b0),
      .req_csr_err          ('0),
      .trk_csr_unexp_valid  (1'b0),
      .trk_csr_unexp        ('0),
      .snp_csr_unexp_valid  (1'b0),
      .snp_csr_unexp        ('0),
      .dat_csr_unexp_valid  (1'b0),
      .dat_csr_unexp        ('0),
      .axi_csr_werr_valid   (1'b0),
      .axi_csr_werr_addr    ('0),
      .axi_csr_werr_resp    ('0),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (dir_csr_ecc_valid),
      .dir_csr_ecc          (dir_csr_ecc),
      .dir_csr_vic_hit      (dir_csr_vic_hit),
      .dir_csr_binv_ovf     (dir_csr_binv_ovf),
      .dir_csr_binv_other   (dir_csr_binv_other),
      .trk_csr_active       ('0),
      .csr_dir_purge_valid  (csr_dir_purge_valid),
      .csr_dir_purge_set    (csr_dir_purge_set),
      .csr_dir_purge_core   (csr_dir_purge_core),
      .dir_csr_purge_ready  (dir_csr_purge_ready),
      .dir_csr_purge_done   (dir_csr_purge_done),
      .dir_csr_retire_valid (dir_csr_retire_valid),
      .dir_csr_retire       (dir_csr_retire),
      .dir_csr_retire_ovf   (dir_csr_retire_ovf),
      .csr_dir_retire_free  (csr_dir_retire_free)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  // ==========================================================================
  // Model types
  // ==========================================================================

  // Holders in a form independent of the pointer layout
  typedef struct {
    fmt_e      fmt;
    bit [63:0] cores;
    bit [15:0] groups;
  } holders_t;

  typedef struct {
    bit       valid;
    tag_t     tag;
    holders_t holders;
  } model_way_t;

  typedef struct {
    model_way_t ways[NUM_WAYS];
    bit [63:0]  plru;
  } model_set_t;

  typedef struct {
    int       vstate;
    line_t    line;
    holders_t holders;
  } model_vic_t;

  typedef struct {
    model_vic_t entries[NUM_VIC];
    bit [63:0]  plru;
  } model_victim_t;

  // Back-invalidation slot as the testbench plays it
  typedef struct {
    bit       busy;
    bit       in_place;
    int       index;
    int       set;
    line_t    line;
    bit       owner_valid;
    int       owner;
    bit       owner_ack;
    int       clear_due;
    bit       clear_sent;
    bit       clear_hold;
  } slot_t;

  // Operation accepted by the port and not yet answered
  typedef struct {
    bit                clear;
    bit                purge;
    bit                reinstall;
    bit                client_ack;
    int                client;
    int                core;
    state_t            state;
    int                trk;
    line_t             line;
    req_op_e           opcode;
    int                source;
    bit                replay;
    int                slot;
    bit                loc_in_vic;
    int                loc_index;
    bit                owner_valid;
    int                accept_cycle;
    bit                sampled;
    bit [NUM_WAYS-1:0] way_locks;
    bit [63:0]         vic_locks;
    bit                expect_slow;
    bit                enable_seen[2];
    int                id;
    int                d1_cycle;
  } op_t;

  // Location that an answered operation holds before its lock is visible
  typedef struct {
    int cycle;
    int client;
    int set;
    bit in_vic;
    int index;
  } claim_t;

  // Expected answer of one operation and what it changes
  typedef struct {
    dir_res_e result;
    int       slot;
    bit       binv_owner;
    bit       hit;
    bit       vic_hit;
    holders_t prior;
    holders_t next;
    bit       loc_valid;
    bit       loc_in_vic;
    int       loc_index;
    bit       start;
    bit       start_in_place;
    int       start_index;
    line_t    start_line;
    holders_t start_holders;
    bit       vic_matched;
    int       written;
    string    events[$];
  } expect_t;

  model_set_t              model          [NUM_SETS];
  model_victim_t           victim;
  slot_t                   slots          [NUM_BINV];

  // Faults written through the backdoor and not yet seen by a lookup
  int                      fault_kind     [NUM_SETS] [NUM_WAYS];
  bit         [CodedW-1:0] fault_raw      [NUM_SETS] [NUM_WAYS];
  bit                      set_touched    [NUM_SETS];

  int                      retired_set    [       $];
  int                      retired_way    [       $];
  int                      expect_ecc_set [       $];
  int                      expect_ecc_way [       $];
  int                      expect_lost_set[       $];
  int                      expect_lost_way[       $];
  int                      expect_lost_due[       $];

  op_t                     inflight       [       $];
  claim_t                  claims         [       $];
  int                      row_check_set  [       $];
  int                      row_check_due  [       $];
  int                      events         [string];

  int                      error_count;
  int                      check_count;
  int                      cycle_count;
  int                      last_progress;
  int                      response_count;
  int                      kill_count;
  int                      ecc_count;
  int                      toggle_count;
  bit                      trace;
  int                      fault_percent;
  int                      random_lock_hold;
  int                      random_ack_hold;
  int                      last_answer_cycle;

  // Pipeline position of every operation in flight, by id, for the current
  // cycle. A row on its first pass in D2 cancels the operation in D1, which
  // enters D0 again two cycles later.
  int                      stage_d0;
  int                      stage_d1;
  int                      stage_d2;
  int                      stage_d3;
  int                      stage_cancel;
  bit                      stage_second;
  int                      next_op_id;
  line_t                   behind_lines   [       $];
  line_t                   behind_lines_prev[     $];

  // Victim directory before the last decision, and the entry that it wrote.
  // An operation answered right behind another made its D2 choices on it.
  model_victim_t           victim_before;
  int                      last_written;
  int                      last_decision_cycle;

  function automatic void fail(string message);
    error_count++;
    $error("t=%0t cycle %0d: %s", $time, cycle_count, message);
    if (error_count >= 50) $fatal(1, "stopped after %0d errors", error_count);
  endfunction

  function automatic void count_event(string name);
    if (events.exists(name)) events[name]++;
    else events[name] = 1;
  endfunction

  function automatic int event_total(string name);
    return events.exists(name) ? events[name] : 0;
  endfunction

  // ==========================================================================
  // Holders
  // ==========================================================================

  function automatic holders_t holders_none();
    holders_t holders;
    holders.fmt    = FMT_INV;
    holders.cores  = '0;
    holders.groups = '0;
    return holders;
  endfunction

  function automatic int count_bits(bit [63:0] value);
    int count;
    count = 0;
    for (int index = 0; index < 64; index++) count += int'(value[index]);
    return count;
  endfunction

  function automatic bit holders_equal(holders_t left, holders_t right);
    return (left.fmt == right.fmt) && (left.cores == right.cores) && (left.groups == right.groups);
  endfunction

  function automatic string holders_text(holders_t holders);
    return
        $sformatf("%s cores=%016h groups=%04h", holders.fmt.name(), holders.cores, holders.groups);
  endfunction

  // Pointer slots are six bits from the bottom of the sharer field
  function automatic holders_t holders_from_state(state_t state, output bit well_formed);
    holders_t holders;
    int       pointers;
    holders     = holders_none();
    holders.fmt = state.fmt;
    well_formed = 1'b1;
    pointers    = 0;
    case (state.fmt)
      FMT_INV: well_formed = (state.sharers == '0);
      FMT_EX, FMT_SH1: pointers = 1;
      FMT_SH2: pointers = 2;
      FMT_SH3: pointers = 3;
      FMT_COARSE: begin
        holders.groups = state.sharers[15:0];
        well_formed    = (state.sharers[SHR_W-1:16] == '0) && (state.sharers[15:0] != '0);
      end
      default: well_formed = 1'b0;
    endcase
    for (int slot = 0; slot < pointers; slot++) begin
      holders.cores[state.sharers[slot*6+:6]] = 1'b1;
    end
    if (pointers > 0) begin
      if (count_bits(holders.cores) != pointers) well_formed = 1'b0;
      if ((state.sharers >> (pointers * 6)) != '0) well_formed = 1'b0;
    end
    return holders;
  endfunction

  function automatic holders_t holders_ex(int core);
    holders_t holders;
    holders = holders_none();
    holders.fmt = FMT_EX;
    holders.cores[core] = 1'b1;
    return holders;
  endfunction

  function automatic fmt_e shared_fmt(int count);
    case (count)
      1: return FMT_SH1;
      2: return FMT_SH2;
      3: return FMT_SH3;
      default: return FMT_INV;
    endcase
  endfunction

  function automatic holders_t holders_add(holders_t prior, int core);
    holders_t next;
    next = prior;
    if (prior.fmt == FMT_COARSE) begin
      next.groups[core/4] = 1'b1;
    end else if (prior.cores[core]) begin
      next = prior;
    end else if (count_bits(prior.cores) < 3) begin
      next.cores[core] = 1'b1;
      next.fmt = shared_fmt(count_bits(next.cores));
    end else begin
      next.fmt = FMT_COARSE;
      for (int other = 0; other < 64; other++) begin
        if (prior.cores[other]) next.groups[other/4] = 1'b1;
      end
      next.groups[core/4] = 1'b1;
      next.cores = '0;
    end
    return next;
  endfunction

  // A coarse line keeps every group
  function automatic holders_t holders_remove(holders_t prior, int core);
    holders_t next;
    next = prior;
    if (prior.fmt == FMT_COARSE || prior.fmt == FMT_INV || !prior.cores[core]) return next;
    next.cores[core] = 1'b0;
    if (next.cores == '0) return holders_none();
    next.fmt = shared_fmt(count_bits(next.cores));
    return next;
  endfunction

  // Entry after each request, from the flow table of the architecture
  function automatic holders_t model_flow(req_op_e opcode, holders_t prior, int requester);
    int       core;
    holders_t next;
    core = requester % 64;
    case (opcode)
      REQ_READ_SHARED: begin
        if (prior.fmt == FMT_INV) return holders_ex(core);
        if (prior.fmt == FMT_EX) begin
          if (prior.cores[core]) return prior;
          next = prior;
          next.cores[core] = 1'b1;
          next.fmt = FMT_SH2;
          return next;
        end
        return holders_add(prior, core);
      end
      REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: return holders_ex(core);
      REQ_EVICT, REQ_WRITE_BACK_FULL: return holders_remove(prior, core);
      REQ_READ_ONCE: return prior;
      default: return holders_none();
    endcase
  endfunction

  // ==========================================================================
  // SECDED code of the entries
  // ==========================================================================

  int code_position[ENTRY_DATA_W];

  function automatic void build_code();
    int position;
    position = 1;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      code_position[index] = position;
    end
  endfunction

  function automatic bit [ECC_W-1:0] model_check(bit [ENTRY_DATA_W-1:0] data);
    bit [HammingW-1:0] hamming;
    bit                parity;
    hamming = '0;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      if (data[index]) hamming ^= code_position[index][HammingW-1:0];
    end
    parity = (^data) ^ (^hamming);
    return {parity, hamming};
  endfunction

  function automatic bit [ENTRY_DATA_W-1:0] model_entry_data(model_way_t way);
    entry_t entry;
    int     slot;
    entry = '0;
    entry.tag = way.tag;
    if (!way.valid) return entry;
    entry.fmt = way.holders.fmt;
    if (way.holders.fmt == FMT_COARSE) begin
      entry.sharers = SHR_W'(way.holders.groups);
    end else begin
      slot = 0;
      for (int core = 0; core < 64; core++) begin
        if (way.holders.cores[core]) begin
          entry.sharers[slot*6+:6] = 6'(core);
          slot++;
        end
      end
    end
    return entry;
  endfunction

  // ==========================================================================
  // Tree PLRU over the ways of a set and over the victim entries. Node k has
  // children 2k+1 and 2k+2, and a set node bit points at the upper half.
  // ==========================================================================

  function automatic bit [63:0] tree_touch(bit [63:0] state, int leaves, int leaf);
    int low;
    int high;
    int node;
    int middle;
    low  = 0;
    high = leaves;
    node = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (leaf < middle) begin
        state[node] = 1'b1;
        high        = middle;
        node        = 2 * node + 1;
      end else begin
        state[node] = 1'b0;
        low         = middle;
        node        = 2 * node + 2;
      end
    end
    return state;
  endfunction

  function automatic bit any_between(bit [63:0] mask, int low, int high);
    for (int index = low; index < high; index++) if (mask[index]) return 1'b1;
    return 1'b0;
  endfunction

  // The walk turns away from a half with no eligible leaf
  function automatic int tree_walk(bit [63:0] state, int leaves, bit [63:0] eligible);
    int low;
    int high;
    int node;
    int middle;
    bit upper;
    if (!any_between(eligible, 0, leaves)) return -1;
    low  = 0;
    high = leaves;
    node = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      upper  = state[node];
      if (upper && !any_between(eligible, middle, high)) upper = 1'b0;
      if (!upper && !any_between(eligible, low, middle)) upper = 1'b1;
      if (upper) begin
        low  = middle;
        node = 2 * node + 2;
      end else begin
        high = middle;
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic int lowest_set(bit [63:0] mask, int size);
    for (int index = 0; index < size; index++) if (mask[index]) return index;
    return -1;
  endfunction

  // ==========================================================================
  // Testbench trackers and CompAck entries
  // ==========================================================================

  int                      trk_state        [NUM_TRK];
  line_t                   trk_line         [NUM_TRK];
  req_op_e                 trk_opcode       [NUM_TRK];
  node_id_t                trk_src          [NUM_TRK];
  int                      trk_timer        [NUM_TRK];
  bit                      trk_hold_forever [NUM_TRK];
  bit                      trk_replay       [NUM_TRK];
  int                      trk_wait_slot    [NUM_TRK];
  int                      trk_last_result  [NUM_TRK];
  int                      trk_last_slot    [NUM_TRK];
  bit                      trk_last_in_vic  [NUM_TRK];
  int                      trk_last_index   [NUM_TRK];
  int                      trk_responses    [NUM_TRK];
  int                      trk_wake_seen    [NUM_TRK];
  trk_lock_t               lock_drive       [NUM_LOCK];
  bit                      trk_reinstall    [NUM_TRK];
  holders_t                trk_written      [NUM_TRK];
  line_t                   ack_line         [NUM_ACK];
  int                      ack_stage        [NUM_ACK];
  holders_t                ack_written      [NUM_ACK];
  int                      ack_timer        [NUM_ACK];
  bit                      ack_hold_forever [NUM_ACK];

  int                      set_inflight     [NUM_SETS];
  int                      set_quiet_after  [NUM_SETS];

  int                      presented_trk;
  int                      presented_ack;
  int                      presented_slot;
  int                      present_pointer;
  int                      kill_percent;
  int                      lock_hold_max;
  int                      ack_percent;
  int                      ack_hold_max;
  int                      clear_delay_min;
  int                      clear_delay_max;
  bit                      hold_clears;
  int                      wake_count;
  int                      accepted_count;
  int                      first_accept_cycle;
  int                      last_accept_cycle;
  bit                      reinstall_on;
  bit                      traffic_stop;
  bit                      hold_port;
  int                      focus_core;
  int                      fault_kinds;
  int                      lost_count;
  int                      last_lost_cycle;
  bit                      lost_valid_q;
  dir_ecc_log_t            lost_q;
  int                      offline_core;

  // Purge walker as the registers should run it
  bit                      purge_running;
  bit                      purge_finished;
  int                      purge_core;
  int                      purge_next_set;
  int                      purge_done_count;
  int                      purge_finish_cycle;
  int                      purge_waited_grants;
  int                      purge_most_waited;
  int                      purge_count;

  function automatic bit line_busy(line_t line);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] != TrkIdle && trk_line[index] == line) return 1'b1;
    end
    for (int index = 0; index < NUM_ACK; index++) begin
      if (lock_drive[NUM_TRK+index].loc.valid && ack_line[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit set_quiet(int set);
    return (set_inflight[set] == 0) && (set_quiet_after[set] <= cycle_count) &&
        !(trk_dir_req_valid && line_set(trk_dir_req.line) == set_idx_t'(set));
  endfunction

  function automatic bit [NUM_WAYS-1:0] retired_ways(int set);
    bit [NUM_WAYS-1:0] ways;
    ways = '0;
    foreach (retired_set[index]) begin
      if (retired_set[index] == set) ways[retired_way[index]] = 1'b1;
    end
    return ways;
  endfunction

  // Ways of a set pinned in place, and the slot of each
  function automatic bit [NUM_WAYS-1:0] pinned_ways(int set, output int pin_slot[NUM_WAYS]);
    bit [NUM_WAYS-1:0] ways;
    ways = '0;
    for (int way = 0; way < NUM_WAYS; way++) pin_slot[way] = -1;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slots[slot].busy && slots[slot].in_place && slots[slot].set == set) begin
        ways[slots[slot].index] = 1'b1;
        pin_slot[slots[slot].index] = slot;
      end
    end
    return ways;
  endfunction

  function automatic int draining_slot(int entry);
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slots[slot].busy && !slots[slot].in_place && slots[slot].index == entry) return slot;
    end
    return -1;
  endfunction

  // A way that holds the written entry of a client, not a location kept free
  function automatic bit held_entry(int client);
    if (!lock_drive[client].loc.valid || lock_drive[client].loc.in_vic) return 1'b0;
    if (client < NUM_TRK) return trk_state[client] == TrkLocked;
    return ack_stage[client-NUM_TRK] == AckIdle;
  endfunction

  function automatic bit way_held(int set, int way);
    for (int client = 0; client < NUM_LOCK; client++) begin
      if (lock_drive[client].loc.valid && !lock_drive[client].loc.in_vic &&
          int'(lock_drive[client].set) == set && int'(lock_drive[client].loc.index) == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int lowest_free_slot();
    for (int slot = 0; slot < NUM_BINV; slot++) if (!slots[slot].busy) return slot;
    return -1;
  endfunction

  function automatic int victim_match(line_t line);
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (victim.entries[entry].vstate != VicFree && victim.entries[entry].line == line) return entry;
    end
    return -1;
  endfunction

  // Lock masks as the design builds them in D1, leaving out the own tracker
  function automatic op_t sample_locks(op_t op);
    op.way_locks = '0;
    op.vic_locks = '0;
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (!trk_dir_lock[index].loc.valid) continue;
      if (index == op.client) continue;
      if (trk_dir_lock[index].loc.in_vic) begin
        op.vic_locks[trk_dir_lock[index].loc.index] = 1'b1;
      end else if (trk_dir_lock[index].set == line_set(op.line)) begin
        op.way_locks[trk_dir_lock[index].loc.index[WAY_W-1:0]] = 1'b1;
      end
    end
    op.sampled   = 1'b1;
    return op;
  endfunction

  // ==========================================================================
  // Decision of one operation in D3
  // ==========================================================================

  function automatic void expect_init(output expect_t result);
    result.result         = DIR_RES_DONE;
    result.slot           = 0;
    result.binv_owner     = 1'b0;
    result.hit            = 1'b0;
    result.vic_hit        = 1'b0;
    result.prior          = holders_none();
    result.next           = holders_none();
    result.loc_valid      = 1'b0;
    result.loc_in_vic     = 1'b0;
    result.loc_index      = 0;
    result.start          = 1'b0;
    result.start_in_place = 1'b0;
    result.start_index    = 0;
    result.start_line     = '0;
    result.start_holders  = holders_none();
    result.vic_matched    = 1'b0;
    result.written        = -1;
    result.events.delete();
  endfunction

  // A way freed in the set takes the lowest valid, unlocked entry of the set
  // as D2 saw it, or the next one where the commit ahead wrote that entry
  function automatic int refill_candidate(int set, bit [63:0] vic_locks, model_victim_t view,
                                          int written, ref expect_t result);
    int first;
    int second;
    first  = -1;
    second = -1;
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (view.entries[entry].vstate == VicValid && !vic_locks[entry] &&
          int'(line_set(view.entries[entry].line)) == set) begin
        if (first < 0) first = entry;
        else if (second < 0) second = entry;
      end
    end
    if (first >= 0 && first == written) begin
      result.events.push_back("refill_second");
      return second;
    end
    return first;
  endfunction

  function automatic void refill(int set, int way, bit [63:0] vic_locks, model_victim_t view,
                                 int written, ref model_set_t row, ref model_victim_t vic,
                                 ref expect_t result);
    int entry;
    entry = refill_candidate(set, vic_locks, view, written, result);
    if (entry < 0) return;
    row.ways[way].valid   = 1'b1;
    row.ways[way].tag     = line_tag(vic.entries[entry].line);
    row.ways[way].holders = vic.entries[entry].holders;
    row.plru              = tree_touch(row.plru, NUM_WAYS, way);
    vic.entries[entry].vstate = VicFree;
    result.written        = entry;
    result.events.push_back("refill");
  endfunction

  // Back-invalidation of the PLRU victim entry that is valid and not locked.
  // Entries matched by operations in flight count as locked for this walk.
  // The walk runs on the entries and tree as D2 saw them. A target that the
  // commit ahead wrote, or that is no longer valid, sends the lookup to
  // replay.
  function automatic void start_victim_binv(bit [63:0] vic_locks, bit [63:0] inflight_locks,
                                            model_victim_t view, int written,
                                            ref model_victim_t vic, ref expect_t result);
    bit [63:0] candidates;
    int        entry;
    int        slot;
    candidates = '0;
    for (int index = 0; index < NUM_VIC; index++) begin
      candidates[index] = (view.entries[index].vstate == VicValid) && !vic_locks[index];
    end
    if ((candidates & inflight_locks) != '0) result.events.push_back("inflight_lock");
    candidates = candidates & ~inflight_locks;
    entry = tree_walk(view.plru, NUM_VIC, candidates);
    slot  = lowest_free_slot();
    result.result = DIR_RES_PARK;
    if (entry < 0 || slot < 0) begin
      result.events.push_back(entry < 0 ? "park_no_entry" : "park_no_slot");
      return;
    end
    if (entry == written || vic.entries[entry].vstate != VicValid) begin
      result.result = DIR_RES_REPLAY;
      result.events.push_back("replay_target_taken");
      return;
    end
    result.binv_owner     = 1'b1;
    result.slot           = slot;
    result.start          = 1'b1;
    result.start_in_place = 1'b0;
    result.start_index    = entry;
    result.start_line     = vic.entries[entry].line;
    result.start_holders  = vic.entries[entry].holders;
    vic.entries[entry].vstate = VicDraining;
    result.written        = entry;
    result.events.push_back("binv_victim");
  endfunction

  function automatic void start_way_binv(int set, int way, ref model_set_t row,
                                         ref expect_t result);
    int slot;
    slot = lowest_free_slot();
    result.result = DIR_RES_PARK;
    if (slot < 0) begin
      result.events.push_back("park_no_slot");
      return;
    end
    result.binv_owner     = 1'b1;
    result.slot           = slot;
    result.start          = 1'b1;
    result.start_in_place = 1'b1;
    result.start_index    = way;
    result.start_line     = {row.ways[way].tag, set_idx_t'(set)};
    result.start_holders  = row.ways[way].holders;
    result.events.push_back("binv_in_place");
  endfunction

  // The decision works on copies of the row and the victim directory, so that
  // it can be taken again with the other enable value
  function automatic void decide(op_t op, bit enable, bit [NUM_WAYS-1:0] way_locks,
                                 bit [63:0] vic_locks, bit [NUM_WAYS-1:0] bad,
                                 bit [63:0] inflight_locks, model_victim_t view, int written,
                                 ref model_set_t row, ref model_victim_t vic,
                                 output expect_t result);
    int                set;
    tag_t              tag;
    int                hit_way;
    int                hit_vic;
    int                free_way;
    int                plru_way;
    int                free_vic;
    int                pin_slot      [NUM_WAYS];
    bit [NUM_WAYS-1:0] pinned;
    bit [NUM_WAYS-1:0] retired;
    bit [  63:0]       free_ways;
    bit [  63:0]       eligible;
    bit [  63:0]       free_entries;
    holders_t          prior;
    holders_t          next;
    bit                next_valid;

    expect_init(result);
    set     = int'(line_set(op.line));
    tag     = line_tag(op.line);
    retired = retired_ways(set);
    pinned  = pinned_ways(set, pin_slot);

    // Entries that fail decoding are lost before the decision
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bad[way]) begin
        row.ways[way].valid   = 1'b0;
        row.ways[way].tag     = '0;
        row.ways[way].holders = holders_none();
      end
    end

    // Clear of a finished back-invalidation
    if (op.clear) begin
      result.result       = DIR_RES_CLEARED;
      result.slot         = op.slot;
      result.loc_valid    = 1'b1;
      result.loc_in_vic   = op.loc_in_vic;
      result.loc_index    = op.loc_index;
      if (op.loc_in_vic) begin
        vic.entries[op.loc_index].vstate = VicFree;
        result.written = op.loc_index;
        result.events.push_back("cleared_victim");
      end else begin
        row.ways[op.loc_index].valid   = 1'b0;
        row.ways[op.loc_index].holders = holders_none();
        result.events.push_back("cleared_way");
        if (!op.owner_valid) begin
          refill(set, op.loc_index, vic_locks, view, written, row, vic, result);
        end
      end
      return;
    end

    hit_way = -1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (row.ways[way].valid && row.ways[way].tag == tag) hit_way = way;
    end
    hit_vic = -1;
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (view.entries[entry].vstate != VicFree && view.entries[entry].line == op.line) begin
        hit_vic = entry;
      end
    end
    result.vic_matched = (hit_vic >= 0);

    // The commit ahead wrote the entry that holds the line
    if (hit_way < 0 && hit_vic >= 0 && hit_vic == written) begin
      result.result = DIR_RES_REPLAY;
      result.events.push_back("replay_hit_taken");
      return;
    end

    // Draining entries and pinned ways send the lookup to wait
    if (hit_vic >= 0 && view.entries[hit_vic].vstate == VicDraining) begin
      result.result = DIR_RES_WAIT;
      result.slot   = draining_slot(hit_vic);
      result.events.push_back("wait_draining");
      return;
    end
    if (hit_way >= 0 && pinned[hit_way]) begin
      result.result = DIR_RES_WAIT;
      result.slot   = pin_slot[hit_way];
      result.events.push_back("wait_pinned");
      return;
    end

    prior = holders_none();
    if (hit_way >= 0) prior = row.ways[hit_way].holders;
    else if (hit_vic >= 0) prior = view.entries[hit_vic].holders;
    if (op.reinstall) begin
      bit well_formed;
      next = holders_from_state(op.state, well_formed);
    end else begin
      next = model_flow(op.opcode, prior, op.source);
    end
    next_valid    = (next.fmt != FMT_INV);
    result.hit    = (hit_way >= 0) || (hit_vic >= 0);
    result.prior  = prior;
    result.next   = next;

    free_ways = '0;
    eligible  = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      free_ways[way] = !row.ways[way].valid && !retired[way] && !bad[way] && !way_locks[way];
      eligible[way]  = row.ways[way].valid && !retired[way] && !way_locks[way] && !pinned[way];
    end
    free_entries = '0;
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      free_entries[entry] = (view.entries[entry].vstate == VicFree) && !vic_locks[entry];
    end
    free_way = lowest_set(free_ways, NUM_WAYS);
    plru_way = tree_walk(row.plru, NUM_WAYS, eligible);
    begin
      bit [63:0] valid_ways;
      valid_ways = '0;
      for (int way = 0; way < NUM_WAYS; way++) valid_ways[way] = row.ways[way].valid;
      if (free_way < 0 && plru_way >= 0 && plru_way != tree_walk(row.plru, NUM_WAYS, valid_ways)) begin
        result.events.push_back("plru_turned");
      end
    end
    free_vic = lowest_set(free_entries, NUM_VIC);
    if (free_vic >= 0 && free_vic == written) begin
      free_entries[free_vic] = 1'b0;
      free_vic = lowest_set(free_entries, NUM_VIC);
      result.events.push_back("free_second");
    end

    // Hit in the row
    if (hit_way >= 0) begin
      if (next_valid) begin
        row.ways[hit_way].holders = next;
        row.plru                  = tree_touch(row.plru, NUM_WAYS, hit_way);
        result.loc_valid          = 1'b1;
        result.loc_index          = hit_way;
        result.events.push_back("row_update");
      end else begin
        row.ways[hit_way].valid   = 1'b0;
        row.ways[hit_way].holders = holders_none();
        result.events.push_back("row_free");
        refill(set, hit_way, vic_locks, view, written, row, vic, result);
      end
      return;
    end

    // Hit in the victim directory
    if (hit_vic >= 0) begin
      result.vic_hit = 1'b1;
      result.written = hit_vic;
      if (!next_valid) begin
        vic.entries[hit_vic].vstate = VicFree;
        result.events.push_back("victim_free");
      end else if (free_way >= 0) begin
        row.ways[free_way].valid    = 1'b1;
        row.ways[free_way].tag      = tag;
        row.ways[free_way].holders  = next;
        row.plru                    = tree_touch(row.plru, NUM_WAYS, free_way);
        vic.entries[hit_vic].vstate = VicFree;
        result.loc_valid            = 1'b1;
        result.loc_index            = free_way;
        result.events.push_back("promote_free");
      end else if (plru_way >= 0 && !enable) begin
        // The way that a swap would move out is back-invalidated in place
        start_way_binv(set, plru_way, row, result);
        result.written = -1;
        result.events.push_back("promote_blocked");
      end else if (plru_way >= 0) begin
        vic.entries[hit_vic].line    = {row.ways[plru_way].tag, set_idx_t'(set)};
        vic.entries[hit_vic].holders = row.ways[plru_way].holders;
        vic.plru                     = tree_touch(vic.plru, NUM_VIC, hit_vic);
        row.ways[plru_way].tag       = tag;
        row.ways[plru_way].holders   = next;
        row.plru                     = tree_touch(row.plru, NUM_WAYS, plru_way);
        result.loc_valid             = 1'b1;
        result.loc_index             = plru_way;
        result.events.push_back("promote_swap");
      end else begin
        vic.entries[hit_vic].holders = next;
        vic.plru                     = tree_touch(vic.plru, NUM_VIC, hit_vic);
        result.loc_valid             = 1'b1;
        result.loc_in_vic            = 1'b1;
        result.loc_index             = hit_vic;
        result.events.push_back("victim_update");
      end
      return;
    end

    // Miss
    if (!next_valid) begin
      result.events.push_back("miss_no_entry");
      return;
    end
    if (free_way >= 0) begin
      row.ways[free_way].valid   = 1'b1;
      row.ways[free_way].tag     = tag;
      row.ways[free_way].holders = next;
      row.plru                   = tree_touch(row.plru, NUM_WAYS, free_way);
      result.loc_valid           = 1'b1;
      result.loc_index           = free_way;
      result.events.push_back("allocate");
      return;
    end
    if (!enable) begin
      if (plru_way >= 0) start_way_binv(set, plru_way, row, result);
      else begin
        result.result = DIR_RES_PARK;
        result.events.push_back("park_no_way");
      end
      return;
    end
    if (free_vic < 0) begin
      start_victim_binv(vic_locks, inflight_locks, view, written, vic, result);
      return;
    end
    result.written = free_vic;
    if (plru_way >= 0) begin
      vic.entries[free_vic].vstate  = VicValid;
      vic.entries[free_vic].line    = {row.ways[plru_way].tag, set_idx_t'(set)};
      vic.entries[free_vic].holders = row.ways[plru_way].holders;
      vic.plru                      = tree_touch(vic.plru, NUM_VIC, free_vic);
      row.ways[plru_way].tag        = tag;
      row.ways[plru_way].holders    = next;
      row.plru                      = tree_touch(row.plru, NUM_WAYS, plru_way);
      result.loc_valid              = 1'b1;
      result.loc_index              = plru_way;
      result.events.push_back("demote");
    end else begin
      vic.entries[free_vic].vstate  = VicValid;
      vic.entries[free_vic].line    = op.line;
      vic.entries[free_vic].holders = next;
      vic.plru                      = tree_touch(vic.plru, NUM_VIC, free_vic);
      result.loc_valid              = 1'b1;
      result.loc_in_vic             = 1'b1;
      result.loc_index              = free_vic;
      result.events.push_back("victim_insert");
    end
  endfunction

  // ==========================================================================
  // Response check against the model
  // ==========================================================================

  function automatic string compare_response(op_t op, expect_t result, dir_trk_rsp_t rsp);
    string    problems;
    holders_t seen_prior;
    holders_t seen_next;
    bit       well_formed;
    flow_t    flow;

    problems = "";
    if (int'(rsp.trk) != op.trk) problems = {problems, $sformatf(" trk %0d", rsp.trk)};
    if (rsp.client_ack != op.client_ack) begin
      problems = {problems, $sformatf(" client_ack %0d", rsp.client_ack)};
    end
    if (rsp.result != result.result) begin
      problems = {problems, $sformatf(" result %s, expected %s", rsp.result.name(),
                                      result.result.name())};
      return problems;
    end

    case (result.result)
      DIR_RES_DONE: begin
        seen_prior = holders_from_state(rsp.prior, well_formed);
        if (!well_formed) problems = {problems, " prior badly formed"};
        seen_next = holders_from_state(rsp.flow.next, well_formed);
        if (!well_formed) problems = {problems, " new state badly formed"};
        if (rsp.hit != result.hit) problems = {problems, $sformatf(" hit %0d", rsp.hit)};
        if (rsp.vic_hit != result.vic_hit) begin
          problems = {problems, $sformatf(" vic_hit %0d", rsp.vic_hit)};
        end
        if (!holders_equal(seen_prior, result.prior)) begin
          problems = {problems, $sformatf(" prior %s, expected %s", holders_text(seen_prior),
                                          holders_text(result.prior))};
        end
        if (!holders_equal(seen_next, result.next)) begin
          problems = {problems, $sformatf(" new %s, expected %s", holders_text(seen_next),
                                          holders_text(result.next))};
        end
        if (op.reinstall) begin
          flow      = '0;
          flow.next = rsp.flow.next;
          if (rsp.flow != flow) problems = {problems, " flow of a re-install is not zero"};
        end else begin
          flow = flow_decode(op.opcode, rsp.prior, node_id_t'(op.source));
          if (rsp.flow != flow) problems = {problems, " flow differs from the flow table"};
        end
        if (rsp.loc.valid != result.loc_valid) begin
          problems = {problems, $sformatf(" loc.valid %0d", rsp.loc.valid)};
        end else if (result.loc_valid && (rsp.loc.in_vic != result.loc_in_vic ||
                                          int'(rsp.loc.index) != result.loc_index)) begin
          problems = {problems, $sformatf(" loc %s %0d, expected %s %0d",
                                          rsp.loc.in_vic ? "entry" : "way", rsp.loc.index,
                                          result.loc_in_vic ? "entry" : "way", result.loc_index)};
        end
      end
      DIR_RES_PARK: begin
        if (rsp.binv_owner != result.binv_owner) begin
          problems = {problems, $sformatf(" binv_owner %0d", rsp.binv_owner)};
        end else if (result.binv_owner && int'(rsp.slot) != result.slot) begin
          problems = {problems, $sformatf(" slot %0d, expected %0d", rsp.slot, result.slot)};
        end
      end
      DIR_RES_WAIT: begin
        if (int'(rsp.slot) != result.slot) begin
          problems = {problems, $sformatf(" slot %0d, expected %0d", rsp.slot, result.slot)};
        end
      end
      DIR_RES_REPLAY: begin
      end
      default: begin
        if (int'(rsp.slot) != result.slot) problems = {problems, $sformatf(" slot %0d", rsp.slot)};
        if (rsp.owner_valid != op.owner_valid) problems = {problems, " owner_valid"};
        if (!rsp.loc.valid || rsp.loc.in_vic != result.loc_in_vic ||
            int'(rsp.loc.index) != result.loc_index) begin
          problems = {problems, " location differs from the clear"};
        end
      end
    endcase

    // Back-invalidation start and counter pulses of the same cycle
    if (dir_binv_start_valid != result.start) begin
      problems = {problems, $sformatf(" binv start %0d, expected %0d", dir_binv_start_valid,
                                      result.start)};
    end else if (result.start) begin
      seen_next = holders_from_state(dir_binv_start.state, well_formed);
      if (int'(dir_binv_start.slot) != result.slot || dir_binv_start.in_place != result.start_in_place ||
          !dir_binv_start.loc.valid || dir_binv_start.loc.in_vic != !result.start_in_place ||
          int'(dir_binv_start.loc.index) != result.start_index ||
          dir_binv_start.line != result.start_line || !holders_equal(seen_next,
                                                                        result.start_holders) ||
          !dir_binv_start.owner_valid || int'(dir_binv_start.owner) != op.trk ||
          dir_binv_start.owner_ack != op.client_ack) begin
        problems = {problems, $sformatf(
            " binv start slot %0d in_place %0d %s %0d line %h owner %0d, expected slot %0d in_place %0d index %0d line %h owner %0d",
            dir_binv_start.slot, dir_binv_start.in_place,
            dir_binv_start.loc.in_vic ? "entry" : "way", dir_binv_start.loc.index,
            dir_binv_start.line, dir_binv_start.owner, result.slot, result.start_in_place,
            result.start_index, result.start_line, op.trk)};
      end
    end
    if (dir_csr_binv_ovf != (result.start && !result.start_in_place)) begin
      problems = {problems, $sformatf(" dir_csr_binv_ovf %0d", dir_csr_binv_ovf)};
    end
    if (dir_csr_binv_other != (result.start && result.start_in_place)) begin
      problems = {problems, $sformatf(" dir_csr_binv_other %0d", dir_csr_binv_other)};
    end
    // The pulse is only checked where the counter definition is plain
    if (result.result == DIR_RES_DONE && result.vic_hit && !dir_csr_vic_hit) begin
      problems = {problems, " no dir_csr_vic_hit for a victim hit"};
    end
    if (!result.vic_matched && dir_csr_vic_hit) problems = {problems, " dir_csr_vic_hit without a victim hit"};
    return problems;
  endfunction

  function automatic string op_text(op_t op);
    if (op.clear) begin
      return $sformatf("clear slot %0d %s %0d line %h owner %0d", op.slot,
                       op.loc_in_vic ? "entry" : "way", op.loc_index, op.line, op.trk);
    end
    if (op.purge) return $sformatf("purge of set %0d for core %0d", line_set(op.line), op.core);
    if (op.reinstall) begin
      return $sformatf("%s %0d re-install line %h (set %0d)", op.client_ack ? "entry" : "tracker",
                       op.trk, op.line, line_set(op.line));
    end
    return $sformatf("tracker %0d %s from %0d line %h (set %0d)%s", op.trk, op.opcode.name(),
                     op.source, op.line, line_set(op.line), op.replay ? " replay" : "");
  endfunction

  function automatic void wake_parked();
    wake_count++;
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkParkWake) begin
        trk_state[index]  = TrkWaiting;
        trk_replay[index] = 1'b1;
      end
    end
  endfunction

  function automatic void drop_lock(int index);
    if (lock_drive[index].loc.valid) begin
      lock_drive[index] = '0;
      wake_parked();
    end
  endfunction

  function automatic void set_lock(int client, int set, bit in_vic, int index);
    lock_drive[client].loc.valid  = 1'b1;
    lock_drive[client].loc.in_vic = in_vic;
    lock_drive[client].loc.index  = $bits(lock_drive[client].loc.index)'(index);
    lock_drive[client].set        = set_idx_t'(set);
  endfunction

  // Victim directory on which the D2 choices were made. Right behind another
  // answer it is the state before that answer, whose written entry the D3
  // check then compares with the choices.
  function automatic void view_for_decision(output model_victim_t view, output int written);
    if (last_decision_cycle == cycle_count - 1) begin
      view    = victim_before;
      written = last_written;
    end else begin
      view    = victim;
      written = -1;
    end
  endfunction

  // The answer comes in the cycle in which the pipeline model has the
  // operation in D3
  function automatic void answer_time(op_t op, output bit slow, output bit [NUM_WAYS-1:0] bad);
    int set;
    set  = int'(line_set(op.line));
    slow = 1'b0;
    bad  = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (fault_kind[set][way] != 0) slow = 1'b1;
      if (fault_kind[set][way] == FaultDouble || fault_kind[set][way] == FaultReserved) begin
        bad[way] = 1'b1;
      end
    end
    last_answer_cycle = cycle_count;
    if (slow != op.expect_slow) fail("fault state changed while an operation was in flight");
    if (!op.sampled) fail($sformatf("%s was never in D1", op_text(op)));
  endfunction

  // Operation that the pipeline model has in D3, taken out of the list
  function automatic bit take_d3(output op_t op);
    if (stage_d3 < 0) return 1'b0;
    foreach (inflight[index]) begin
      if (inflight[index].id == stage_d3) begin
        op = inflight[index];
        inflight.delete(index);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int find_op(int id);
    foreach (inflight[index]) if (inflight[index].id == id) return index;
    return -1;
  endfunction

  // Locks seen in D1 and the claims answered since, without the own client
  function automatic void decision_locks(op_t op, output bit [NUM_WAYS-1:0] way_locks,
                                         output bit [63:0] vic_locks);
    int set;
    set       = int'(line_set(op.line));
    way_locks = op.way_locks;
    vic_locks = op.vic_locks;
    foreach (claims[index]) begin
      if (claims[index].cycle < op.d1_cycle || claims[index].cycle >= cycle_count - 1) continue;
      if (claims[index].client == op.client) continue;
      if (claims[index].in_vic) vic_locks[claims[index].index] = 1'b1;
      else if (claims[index].set == set) way_locks[claims[index].index] = 1'b1;
    end
  endfunction

  // The second pass writes the corrected row back, whatever the result. Each
  // uncorrectable way is reported to the clients one cycle after the answer,
  // one way a cycle, and to the registers one cycle later.
  function automatic void finish_answer(int set, bit slow, bit [NUM_WAYS-1:0] bad);
    if (slow) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (bad[way]) begin
          bit present;
          present = 1'b0;
          foreach (retired_set[index]) begin
            if (retired_set[index] == set && retired_way[index] == way) present = 1'b1;
          end
          if (!present && retired_set.size() < NUM_RETIRE) begin
            retired_set.push_back(set);
            retired_way.push_back(way);
          end
          expect_ecc_set.push_back(set);
          expect_ecc_way.push_back(way);
          expect_lost_set.push_back(set);
          expect_lost_way.push_back(way);
          expect_lost_due.push_back(cycle_count + 1);
        end
        fault_kind[set][way] = 0;
      end
    end
    set_inflight[set]--;
    set_quiet_after[set] = cycle_count + 3;
    row_check_set.push_back(set);
    row_check_due.push_back(cycle_count + RowCheckDelay);
  endfunction

  function automatic void check_response(dir_trk_rsp_t rsp);
    op_t                        op;
    int                         set;
    bit       [NUM_WAYS-1:0]    bad;
    bit       [NUM_WAYS-1:0]    way_locks;
    bit       [      63:0]      vic_locks;
    bit                         slow;
    bit                         enable;
    bit       [      63:0]      inflight_locks;
    model_set_t                 row;
    model_victim_t              vic;
    expect_t                    result;
    string                      problems;
    int                         trk;
    model_victim_t              view;
    int                         written;

    check_count++;
    response_count++;
    if (!take_d3(op)) begin
      fail($sformatf("response for tracker %0d with no operation in D3", rsp.trk));
      return;
    end
    set = int'(line_set(op.line));
    if (op.purge) begin
      fail($sformatf("tracker response while the purge of set %0d was due", set));
      return;
    end
    answer_time(op, slow, bad);
    decision_locks(op, way_locks, vic_locks);
    view_for_decision(view, written);
    inflight_locks = '0;
    foreach (behind_lines_prev[index]) begin
      for (int entry = 0; entry < NUM_VIC; entry++) begin
        if (view.entries[entry].vstate != VicFree && view.entries[entry].line == behind_lines_prev[index]) begin
          inflight_locks[entry] = 1'b1;
        end
      end
    end

    // The enable is read once for the decision, in a cycle the specification
    // leaves open, so a decision on either value seen from D1 to D3 is taken
    enable = csr_dir_victim_enable;
    row    = model[set];
    vic    = victim;
    decide(op, enable, way_locks, vic_locks, bad, inflight_locks, view, written, row, vic, result);
    problems = compare_response(op, result, rsp);
    if (problems != "" && op.enable_seen[!enable]) begin
      model_set_t    other_row;
      model_victim_t other_vic;
      expect_t       other;
      other_row = model[set];
      other_vic = victim;
      decide(op, !enable, way_locks, vic_locks, bad, inflight_locks, view, written, other_row,
             other_vic, other);
      if (compare_response(op, other, rsp) == "") begin
        problems = "";
        row      = other_row;
        vic      = other_vic;
        result   = other;
        count_event("enable_before_d3");
      end
    end
    if (trace) begin
      $display("cycle %0d: answer %s: %s slot %0d loc %0d/%0d/%0d start %0d%s", cycle_count,
               op_text(op), rsp.result.name(), rsp.slot, rsp.loc.valid, rsp.loc.in_vic,
               rsp.loc.index, dir_binv_start_valid, (inflight_locks != '0) ?
               $sformatf(" in flight %h", inflight_locks) : "");
      foreach (result.events[index]) $display("    %s", result.events[index]);
    end
    if (problems != "") fail($sformatf("%s:%s", op_text(op), problems));

    // Commit the expected change, not the seen one
    victim_before       = victim;
    last_written        = result.written;
    last_decision_cycle = cycle_count;
    model[set]          = row;
    victim              = vic;
    check_model_invariant(set);
    foreach (result.events[index]) count_event(result.events[index]);
    if (result.start) begin
      slots[result.slot].busy        = 1'b1;
      slots[result.slot].in_place    = result.start_in_place;
      slots[result.slot].index       = result.start_index;
      slots[result.slot].set         = result.start_in_place ?
          set : int'(line_set(result.start_line));
      slots[result.slot].line        = result.start_line;
      slots[result.slot].owner_valid = 1'b1;
      slots[result.slot].owner       = op.trk;
      slots[result.slot].owner_ack   = op.client_ack;
      slots[result.slot].clear_due   = cycle_count + clear_delay_min +
          $urandom_range(clear_delay_max - clear_delay_min);
      slots[result.slot].clear_sent  = 1'b0;
      slots[result.slot].clear_hold  = hold_clears;
    end

    finish_answer(set, slow, bad);

    // Testbench trackers and slots act on what the model expected
    trk = op.trk;
    if (op.clear) begin
      slots[op.slot].busy = 1'b0;
      if (op.owner_valid && op.client_ack) begin
        claims.push_back('{cycle_count, NUM_TRK + trk, int'(line_set(ack_line[trk])),
                           op.loc_in_vic, op.loc_index});
        set_lock(NUM_TRK + trk, int'(line_set(ack_line[trk])), op.loc_in_vic, op.loc_index);
        if (ack_stage[trk] != AckOwner) fail($sformatf("CompAck owner %0d was not parked", trk));
        ack_stage[trk] = AckWant;
      end else if (op.owner_valid) begin
        claims.push_back('{cycle_count, trk, int'(line_set(trk_line[trk])), op.loc_in_vic,
                           op.loc_index});
        set_lock(trk, int'(line_set(trk_line[trk])), op.loc_in_vic, op.loc_index);
        if (trk_state[trk] != TrkParkOwner) fail($sformatf("owner %0d was not parked", trk));
        trk_state[trk]       = TrkWaiting;
        trk_replay[trk]      = 1'b1;
        trk_last_result[trk] = ResCleared;
        trk_responses[trk]++;
      end
      for (int index = 0; index < NUM_TRK; index++) begin
        if (trk_state[index] == TrkWaitSlot && trk_wait_slot[index] == op.slot) begin
          trk_state[index]  = TrkWaiting;
          trk_replay[index] = 1'b1;
        end
      end
      wake_parked();
      last_progress = cycle_count;
      return;
    end

    if (op.client_ack) begin
      ack_answer(op, result, set);
      return;
    end
    if (op.reinstall) begin
      count_event($sformatf("reinstall_%s", result.result.name()));
      foreach (result.events[index]) count_event({"reinstall_", result.events[index]});
    end

    trk_responses[trk]++;
    trk_last_slot[trk] = result.slot;
    if (result.result == DIR_RES_REPLAY) begin
      trk_state[trk]  = TrkWaiting;
      trk_replay[trk] = 1'b1;
      return;
    end
    case (result.result)
      DIR_RES_DONE: begin
        last_progress         = cycle_count;
        trk_last_result[trk]  = ResDone;
        trk_last_in_vic[trk]  = result.loc_in_vic;
        trk_last_index[trk]   = result.loc_valid ? result.loc_index : -1;
        trk_reinstall[trk]    = 1'b0;
        if (result.loc_valid) begin
          claims.push_back('{cycle_count, trk, set, result.loc_in_vic, result.loc_index});
          set_lock(trk, set, result.loc_in_vic, result.loc_index);
          trk_written[trk]           = result.next;
          trk_state[trk]             = TrkLocked;
          trk_timer[trk]             = $urandom_range(lock_hold_max);
        end else begin
          drop_lock(trk);
          trk_state[trk] = TrkIdle;
          // A line found and left INV frees its way or entry, which is a wake event too
          if (result.hit) wake_parked();
        end
      end
      DIR_RES_PARK: begin
        trk_replay[trk] = 1'b1;
        if (result.binv_owner) begin
          trk_last_result[trk] = ResParkOwner;
          trk_state[trk]       = TrkParkOwner;
        end else begin
          trk_last_result[trk] = ResPark;
          // A wake event while the lookup was in flight is not lost
          trk_state[trk] = (wake_count != trk_wake_seen[trk]) ? TrkWaiting : TrkParkWake;
        end
      end
      default: begin
        trk_last_result[trk] = ResWait;
        trk_replay[trk]      = 1'b1;
        trk_state[trk]       = TrkWaitSlot;
        trk_wait_slot[trk]   = result.slot;
      end
    endcase
  endfunction

  // ==========================================================================
  // Re-install clients
  // ==========================================================================

  // Pointers go into the slots in core order
  function automatic state_t state_from_holders(holders_t holders);
    state_t state;
    int     slot;
    state.fmt     = holders.fmt;
    state.sharers = '0;
    slot          = 0;
    if (holders.fmt == FMT_COARSE) begin
      state.sharers[15:0] = holders.groups;
    end else begin
      for (int core = 0; core < 64; core++) begin
        if (holders.cores[core]) begin
          state.sharers[slot*6+:6] = 6'(core);
          slot++;
        end
      end
    end
    return state;
  endfunction

  function automatic void ack_answer(op_t op, expect_t result, int set);
    int entry;
    entry = op.trk;
    count_event($sformatf("ack_reinstall_%s", result.result.name()));
    if (!op.reinstall || ack_stage[entry] != AckInflight) begin
      fail($sformatf("answer for CompAck entry %0d, which sent no re-install", entry));
      return;
    end
    case (result.result)
      DIR_RES_DONE: begin
        last_progress     = cycle_count;
        ack_stage[entry]  = AckIdle;
        ack_written[entry] = result.next;
        claims.push_back('{cycle_count, NUM_TRK + entry, set, result.loc_in_vic, result.loc_index});
        set_lock(NUM_TRK + entry, set, result.loc_in_vic, result.loc_index);
      end
      DIR_RES_PARK: ack_stage[entry] = result.binv_owner ? AckOwner : AckWant;
      default: ack_stage[entry] = AckWant;
    endcase
  endfunction

  // A client whose lock names the reported way in the pulse cycle has lost
  // its entry and must write it again before it completes
  function automatic void lost_pulse();
    int set;
    int way;
    int expected_cycle;
    lost_count++;
    check_count++;
    if (expect_lost_set.size() == 0) begin
      fail($sformatf("lost entry set %0d way %0d with no uncorrectable way due", dir_trk_lost.set,
                     dir_trk_lost.way));
      return;
    end
    set = expect_lost_set.pop_front();
    way = expect_lost_way.pop_front();
    expected_cycle = expect_lost_due.pop_front();
    if (last_lost_cycle + 1 > expected_cycle) expected_cycle = last_lost_cycle + 1;
    last_lost_cycle = cycle_count;
    if (int'(dir_trk_lost.set) != set || int'(dir_trk_lost.way) != way) begin
      fail($sformatf("lost entry set %0d way %0d, expected set %0d way %0d", dir_trk_lost.set,
                     dir_trk_lost.way, set, way));
    end
    if (cycle_count != expected_cycle) begin
      fail($sformatf("lost entry set %0d way %0d reported %0d cycles late", set, way,
                     cycle_count - expected_cycle));
    end
    for (int client = 0; client < NUM_LOCK; client++) begin
      if (!trk_dir_lock[client].loc.valid || trk_dir_lock[client].loc.in_vic ||
          int'(trk_dir_lock[client].set) != set ||
          int'(trk_dir_lock[client].loc.index) != way) continue;
      if (trace) begin
        $display("cycle %0d: client %0d lost set %0d way %0d", cycle_count, client, set, way);
      end
      if (!reinstall_on) continue;
      if (client < NUM_TRK) begin
        // A location kept free for a parked tracker holds no entry of its
        // own, so there is nothing to write again
        if (trk_state[client] != TrkLocked) begin
          count_event("lost_kept_location");
          continue;
        end
        count_event("lost_tracker");
        trk_state[client]     = TrkWaiting;
        trk_reinstall[client] = 1'b1;
        trk_replay[client]    = 1'b1;
      end else begin
        if (ack_stage[client-NUM_TRK] != AckIdle) continue;
        count_event("lost_ack");
        ack_stage[client-NUM_TRK] = AckWant;
      end
    end
  endfunction

  // ==========================================================================
  // Purge
  // ==========================================================================

  // The purge edits the row and the valid victim entries of one set in D3.
  // Only the lowest freed way that nobody holds locked is refilled, from the
  // lowest valid unlocked entry of the set as it was read.
  function automatic void decide_purge(op_t op, bit [NUM_WAYS-1:0] way_locks,
                                       bit [63:0] vic_locks, bit [NUM_WAYS-1:0] bad,
                                       model_victim_t view, int written,
                                       inout model_set_t row, inout model_victim_t vic,
                                       inout string notes[$], output int purge_written);
    int                set;
    int                candidate;
    int                way;
    int                pin_slot [NUM_WAYS];
    bit [NUM_WAYS-1:0] pinned;
    bit [NUM_WAYS-1:0] freed;
    holders_t          after;
    set    = int'(line_set(op.line));
    pinned = pinned_ways(set, pin_slot);
    freed  = '0;

    for (int index = 0; index < NUM_WAYS; index++) begin
      if (bad[index]) begin
        row.ways[index].valid   = 1'b0;
        row.ways[index].tag     = '0;
        row.ways[index].holders = holders_none();
      end
    end

    purge_written = -1;
    begin
      expect_t choice;
      expect_init(choice);
      candidate = refill_candidate(set, vic_locks, view, written, choice);
      foreach (choice.events[index]) notes.push_back({"purge_", choice.events[index]});
    end

    for (int index = 0; index < NUM_WAYS; index++) begin
      if (!row.ways[index].valid) continue;
      if (row.ways[index].holders.fmt == FMT_COARSE) begin
        if (row.ways[index].holders.groups[op.core/4]) notes.push_back("purge_keep_coarse");
        continue;
      end
      if (!row.ways[index].holders.cores[op.core]) continue;
      if (pinned[index]) begin
        notes.push_back("purge_skip_pinned");
        continue;
      end
      after = holders_remove(row.ways[index].holders, op.core);
      if (after.fmt == FMT_INV) begin
        row.ways[index].valid = 1'b0;
        freed[index]          = 1'b1;
        notes.push_back(way_locks[index] ? "purge_free_locked_way" : "purge_free_way");
      end else begin
        notes.push_back("purge_shrink_way");
      end
      row.ways[index].holders = after;
    end

    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (vic.entries[entry].vstate == VicFree ||
          int'(line_set(vic.entries[entry].line)) != set) continue;
      if (vic.entries[entry].holders.fmt == FMT_COARSE) begin
        if (vic.entries[entry].holders.groups[op.core/4]) notes.push_back("purge_keep_coarse");
        continue;
      end
      if (!vic.entries[entry].holders.cores[op.core]) continue;
      if (vic.entries[entry].vstate == VicDraining) begin
        notes.push_back("purge_skip_draining");
        continue;
      end
      after = holders_remove(vic.entries[entry].holders, op.core);
      vic.entries[entry].holders = after;
      if (after.fmt == FMT_INV) begin
        vic.entries[entry].vstate = VicFree;
        notes.push_back("purge_free_entry");
      end else begin
        notes.push_back("purge_shrink_entry");
      end
    end

    way = lowest_set(64'(freed & ~way_locks), NUM_WAYS);
    if (way < 0) return;
    if (candidate < 0) begin
      notes.push_back("purge_no_candidate");
    end else if (vic.entries[candidate].vstate != VicValid) begin
      notes.push_back("purge_candidate_emptied");
    end else begin
      row.ways[way].valid       = 1'b1;
      row.ways[way].tag         = line_tag(vic.entries[candidate].line);
      row.ways[way].holders     = vic.entries[candidate].holders;
      row.plru                  = tree_touch(row.plru, NUM_WAYS, way);
      vic.entries[candidate].vstate = VicFree;
      purge_written             = candidate;
      notes.push_back("purge_refill");
    end
  endfunction

  function automatic void check_purge_done();
    op_t               op;
    int                set;
    bit                slow;
    bit [NUM_WAYS-1:0] bad;
    bit [NUM_WAYS-1:0] way_locks;
    bit [      63:0]   vic_locks;
    string             notes[$];
    model_victim_t     view;
    model_victim_t     prior_victim;
    int                written;
    int                purge_written;
    check_count++;
    if (!take_d3(op) || !op.purge) begin
      fail("purge done with no purge operation in D3");
      return;
    end
    set = int'(line_set(op.line));
    answer_time(op, slow, bad);
    decision_locks(op, way_locks, vic_locks);
    if (dir_binv_start_valid || dir_csr_binv_ovf || dir_csr_binv_other || dir_csr_vic_hit) begin
      fail("back-invalidation start or counter pulse with a purge");
    end
    view_for_decision(view, written);
    prior_victim = victim;
    decide_purge(op, way_locks, vic_locks, bad, view, written, model[set], victim, notes,
                 purge_written);
    victim_before       = prior_victim;
    last_written        = purge_written;
    last_decision_cycle = cycle_count;
    check_model_invariant(set);
    if (trace) begin
      $display("cycle %0d: done %s", cycle_count, op_text(op));
      foreach (notes[index]) $display("    %s", notes[index]);
    end
    foreach (notes[index]) count_event(notes[index]);
    finish_answer(set, slow, bad);
    purge_done_count++;
    last_progress = cycle_count;
    if (purge_done_count == NUM_SETS) begin
      purge_running      = 1'b0;
      purge_finished     = 1'b1;
      purge_finish_cycle = cycle_count;
    end
    // The purge is not a wake event of the trackers. Waking them anyway only
    // adds replays, and keeps a directed test from parking on room it freed.
    wake_parked();
  endfunction

  // No way and no valid victim entry may point at the purged core, apart
  // from coarse entries, pinned ways and draining entries
  function automatic void check_purged(int core);
    int pin_slot[NUM_WAYS];
    check_count++;
    for (int set = 0; set < NUM_SETS; set++) begin
      bit [NUM_WAYS-1:0] pinned;
      pinned = pinned_ways(set, pin_slot);
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (model[set].ways[way].valid && model[set].ways[way].holders.fmt != FMT_COARSE &&
            model[set].ways[way].holders.cores[core] && !pinned[way]) begin
          fail($sformatf("set %0d way %0d still holds core %0d after the purge", set, way, core));
        end
      end
    end
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (victim.entries[entry].vstate == VicValid &&
          victim.entries[entry].holders.fmt != FMT_COARSE &&
          victim.entries[entry].holders.cores[core]) begin
        fail($sformatf("entry %0d still holds core %0d after the purge", entry, core));
      end
    end
  endfunction

  // ==========================================================================
  // State checks
  // ==========================================================================

  // Invariant 1: a line is in at most one of its row and the victim entries
  function automatic void check_model_invariant(int set);
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (victim.entries[entry].vstate == VicFree) continue;
      for (int other = entry + 1; other < NUM_VIC; other++) begin
        if (victim.entries[other].vstate != VicFree &&
            victim.entries[other].line == victim.entries[entry].line) begin
          fail($sformatf("model: line %h in entries %0d and %0d", victim.entries[entry].line,
                         entry, other));
        end
      end
      if (int'(line_set(victim.entries[entry].line)) != set) continue;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (model[set].ways[way].valid &&
            model[set].ways[way].tag == line_tag(victim.entries[entry].line)) begin
          fail($sformatf("model: line %h in way %0d and entry %0d", victim.entries[entry].line,
                         way, entry));
        end
      end
    end
  endfunction

  // Entries of the design against the model, after every change
  function automatic void check_victim();
    vic_entry_t seen;
    holders_t   holders;
    bit         well_formed;
    int         errors;
    errors = error_count;
    check_count++;
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      seen = u_dut.u_vic.entry_q[entry];
      if (int'(seen.vstate) != victim.entries[entry].vstate) begin
        fail($sformatf("entry %0d: state %0d, expected %0d (line %h, expected %h)", entry,
                       seen.vstate, victim.entries[entry].vstate, seen.line,
                       victim.entries[entry].line));
        continue;
      end
      if (victim.entries[entry].vstate == VicFree) continue;
      holders = holders_from_state({seen.fmt, seen.sharers}, well_formed);
      if (seen.line != victim.entries[entry].line || !well_formed ||
          !holders_equal(holders, victim.entries[entry].holders)) begin
        fail($sformatf("entry %0d: line %h %s, expected line %h %s", entry, seen.line,
                       holders_text(holders), victim.entries[entry].line,
                       holders_text(victim.entries[entry].holders)));
      end
    end
    if (error_count != errors) $fatal(1, "victim entries differ from the model");
  endfunction

  task automatic read_row(int set, output dir_row_t row);
    logic [ROW_W-1:0] raw;
    u_dut.u_row_backdoor.read_row(set_idx_t'(set), raw);
    row = dir_row_t'(raw);
  endtask

  task automatic write_row(int set, dir_row_t row);
    u_dut.u_row_backdoor.write_row(set_idx_t'(set), ROW_W'(row));
  endtask

  task automatic check_row(int set);
    dir_row_t row;
    read_row(set, row);
    check_count++;
    check_model_invariant(set);
    if (row.plru != model[set].plru[PLRU_W-1:0]) begin
      fail($sformatf("set %0d: PLRU %h, expected %h", set, row.plru,
                     model[set].plru[PLRU_W-1:0]));
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      bit [CodedW-1:0] expected;
      if (fault_kind[set][way] != 0) begin
        expected = fault_raw[set][way];
      end else begin
        bit [ENTRY_DATA_W-1:0] data;
        data     = model_entry_data(model[set].ways[way]);
        expected = {model_check(data), data};
      end
      if (row.ways[way] !== expected) begin
        bit       well_formed;
        holders_t holders;
        holders = holders_from_state({row.ways[way].entry.fmt, row.ways[way].entry.sharers},
                                     well_formed);
        // Pointer order is free, so compare the holders when the bits differ
        if (fault_kind[set][way] == 0 && model[set].ways[way].valid && well_formed &&
            row.ways[way].entry.tag == model[set].ways[way].tag &&
            holders_equal(holders, model[set].ways[way].holders) &&
            row.ways[way].check == model_check(row.ways[way].entry)) begin
          continue;
        end
        fail($sformatf("set %0d way %0d: row holds %h, expected %h", set, way, row.ways[way],
                       expected));
      end
    end
  endtask

  task automatic check_rows(bit touched_only);
    for (int set = 0; set < NUM_SETS; set++) begin
      if (touched_only && !set_touched[set]) continue;
      check_row(set);
    end
  endtask

  // ==========================================================================
  // Cycle engine: sample at the rising edge, drive at the falling edge, and
  // let the test sequence act one time unit after the rising edge
  // ==========================================================================

  bit kill_next;
  bit accepted_now;
  bit engine_on;

  always @(posedge clk) begin
    if (engine_on) sample();
  end

  always @(negedge clk) begin
    if (engine_on) drive();
  end

  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  function automatic bit demand();
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] != TrkIdle && trk_state[index] != TrkLocked) return 1'b1;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slots[slot].busy && !slots[slot].clear_hold) return 1'b1;
    end
    for (int index = 0; index < NUM_ACK; index++) if (ack_stage[index] != AckIdle) return 1'b1;
    return 1'b0;
  endfunction

  // Lines of the operations behind D2, which a back-invalidation target
  // chosen in this cycle leaves alone, then one step of the pipeline model
  function automatic void advance_stages(int accepted_id);
    int  d0_index;
    int  d1_index;
    bit  hold;
    int  next_d0;
    behind_lines.delete();
    d0_index = find_op(stage_d0);
    d1_index = find_op(stage_d1);
    if (d0_index >= 0 && !inflight[d0_index].purge && !trk_dir_kill) begin
      behind_lines.push_back(inflight[d0_index].line);
    end
    if (d1_index >= 0 && !inflight[d1_index].purge) behind_lines.push_back(inflight[d1_index].line);
    behind_lines_prev = behind_lines;

    hold = (stage_d2 >= 0) && !stage_second && (find_op(stage_d2) >= 0) &&
        inflight[find_op(stage_d2)].expect_slow;
    if (stage_cancel >= 0 && accepted_id >= 0) fail("an operation accepted while a cancelled one waits");
    next_d0 = (stage_cancel >= 0) ? stage_cancel : accepted_id;
    if (hold && stage_d1 >= 0) count_event("cancel_behind_corrected");
    stage_d3     = hold ? -1 : stage_d2;
    stage_cancel = hold ? stage_d1 : -1;
    stage_d2     = hold ? stage_d2 : stage_d1;
    stage_second = hold;
    stage_d1     = (d0_index >= 0) ? stage_d0 : -1;
    stage_d0     = next_d0;
  endfunction

  function automatic void sample();
    int accepted_id;
    cycle_count++;
    accepted_now = 1'b0;
    accepted_id  = -1;

    // Entries as left by the previous D3
    if (rst_n) check_victim();

    // Uncorrectable reports
    if (rst_n && dir_csr_ecc_valid) begin
      ecc_count++;
      if (expect_ecc_set.size() == 0) begin
        fail($sformatf("unexpected report set %0d way %0d", dir_csr_ecc.set, dir_csr_ecc.way));
      end else begin
        int set;
        int way;
        set = expect_ecc_set.pop_front();
        way = expect_ecc_way.pop_front();
        check_count++;
        if (int'(dir_csr_ecc.set) != set || int'(dir_csr_ecc.way) != way) begin
          fail($sformatf("report set %0d way %0d, expected set %0d way %0d", dir_csr_ecc.set,
                         dir_csr_ecc.way, set, way));
        end
      end
    end

    // Lost entries, and their copy to the registers one cycle later
    if (rst_n) begin
      check_count++;
      if (dir_csr_ecc_valid != lost_valid_q || (lost_valid_q && dir_csr_ecc != lost_q)) begin
        fail("ECC report is not the lost entry of the previous cycle");
      end
      lost_valid_q = dir_trk_lost_valid;
      lost_q       = dir_trk_lost;
      if (dir_trk_lost_valid) lost_pulse();
    end

    if (rst_n && dir_csr_purge_done) begin
      if (dir_trk_rsp_valid) fail("purge done and a response in one cycle");
      check_purge_done();
    end else if (rst_n && dir_trk_rsp_valid) begin
      check_response(dir_trk_rsp);
    end else if (rst_n && (dir_binv_start_valid || dir_csr_binv_ovf || dir_csr_binv_other ||
                           dir_csr_vic_hit)) begin
      fail("back-invalidation start or counter pulse without a response");
    end
    if (rst_n && stage_d3 >= 0 && find_op(stage_d3) >= 0) begin
      op_t op;
      op = inflight[find_op(stage_d3)];
      fail($sformatf("%s not answered in its D3 cycle (accepted in cycle %0d)", op_text(op),
                     op.accept_cycle));
      inflight.delete(find_op(stage_d3));
      set_inflight[int'(line_set(op.line))]--;
    end

    if (rst_n && csr_dir_purge_valid && dir_csr_purge_ready) begin
      op_t op;
      if (trk_dir_req_valid && dir_trk_req_ready) fail("purge and tracker operation in one cycle");
      if (!purge_running) fail("purge operation while no purge runs");
      if (int'(csr_dir_purge_set) != purge_next_set || int'(csr_dir_purge_core) != purge_core) begin
        fail($sformatf("purge of set %0d core %0d, expected set %0d core %0d", csr_dir_purge_set,
                       csr_dir_purge_core, purge_next_set, purge_core));
      end
      op              = '{default: 0};
      op.purge        = 1'b1;
      op.client       = -1;
      op.core         = int'(csr_dir_purge_core);
      op.line         = make_line(int'(csr_dir_purge_set), 0);
      op.accept_cycle = cycle_count;
      op.id           = next_op_id++;
      accepted_id     = op.id;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (fault_kind[int'(csr_dir_purge_set)][way] != 0) op.expect_slow = 1'b1;
      end
      inflight.push_back(op);
      if (trace) $display("cycle %0d: accept %s", cycle_count, op_text(op));
      set_inflight[int'(csr_dir_purge_set)]++;
      set_touched[int'(csr_dir_purge_set)] = 1'b1;
      purge_next_set++;
      purge_count++;
      purge_waited_grants = 0;
    end else if (rst_n && csr_dir_purge_valid) begin
      // A waiting purge is granted after at most PurgeShare - 1 other grants
      if (trk_dir_req_valid && dir_trk_req_ready) begin
        purge_waited_grants++;
        if (purge_waited_grants == PurgeShare - 1) count_event("purge_waited_full_share");
      end
      if (purge_waited_grants > purge_most_waited) purge_most_waited = purge_waited_grants;
      if (purge_waited_grants > PurgeShare - 1) begin
        fail($sformatf("purge waited behind %0d grants", purge_waited_grants));
      end
    end

    if (rst_n && trk_dir_req_valid && dir_trk_req_ready) begin
      op_t op;
      op              = '{default: 0};
      op.clear        = (presented_slot >= 0);
      op.reinstall    = (trk_dir_req.op == DIR_OP_REINSTALL);
      op.client_ack   = trk_dir_req.client_ack;
      op.state        = trk_dir_req.state;
      op.sampled      = 1'b0;
      op.way_locks    = '0;
      op.vic_locks    = '0;
      op.accept_cycle = cycle_count;
      op.line         = trk_dir_req.line;
      op.opcode       = trk_dir_req.opcode;
      op.source       = int'(trk_dir_req.src_id);
      op.replay       = !op.clear && !op.client_ack && !op.reinstall &&
          trk_replay[int'(trk_dir_req.trk)];
      op.trk          = int'(trk_dir_req.trk);
      op.slot         = int'(trk_dir_req.slot);
      op.loc_in_vic   = trk_dir_req.loc.in_vic;
      op.loc_index    = int'(trk_dir_req.loc.index);
      op.owner_valid  = trk_dir_req.owner_valid;
      op.client       = op.clear ? -1 : (op.client_ack ? NUM_TRK + op.trk : op.trk);
      op.expect_slow  = 1'b0;
      op.enable_seen  = '{1'b0, 1'b0};
      op.id           = next_op_id++;
      accepted_id     = op.id;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (fault_kind[int'(line_set(op.line))][way] != 0) op.expect_slow = 1'b1;
      end
      inflight.push_back(op);
      if (trace) $display("cycle %0d: accept %s", cycle_count, op_text(op));
      accepted_now = 1'b1;
      set_inflight[int'(line_set(op.line))]++;
      set_touched[int'(line_set(op.line))] = 1'b1;
      if (op.clear) begin
        slots[presented_slot].clear_sent = 1'b1;
        kill_next = 1'b0;
      end else if (op.client_ack) begin
        ack_stage[presented_ack] = AckInflight;
        kill_next = 1'b0;
      end else begin
        trk_state[presented_trk]     = TrkInflight;
        trk_wake_seen[presented_trk] = wake_count;
        accepted_count++;
        if (first_accept_cycle < 0) first_accept_cycle = cycle_count;
        last_accept_cycle = cycle_count;
        if (!op.replay) last_progress = cycle_count;
        kill_next = !op.replay && !op.reinstall && ($urandom_range(99) < kill_percent);
      end
    end

    // Locks as the design samples them in D1, and the enable values of D1 on
    foreach (inflight[index]) begin
      int id;
      id = inflight[index].id;
      if (id == stage_d1 || id == stage_d2 || id == stage_d3) begin
        inflight[index].enable_seen[csr_dir_victim_enable] = 1'b1;
      end
      if (id == stage_d1) begin
        inflight[index]          = sample_locks(inflight[index]);
        inflight[index].d1_cycle = cycle_count;
      end
    end
    if (rst_n) advance_stages(accepted_id);
    while (claims.size() > 0 && claims[0].cycle < cycle_count - ClaimWindow) void'(claims.pop_front());

    if (!demand()) last_progress = cycle_count;
    if (cycle_count - last_progress > WatchdogCycles) begin
      $fatal(1, "watchdog: no lookup finished and no new lookup for %0d cycles", WatchdogCycles);
    end
  endfunction

  // A completing tracker hands its lock to a CompAck entry or drops it
  function automatic void complete_tracker(int trk);
    int entry;
    entry = -1;
    if (lock_drive[trk].loc.valid && $urandom_range(99) < ack_percent) begin
      for (int index = 0; index < NUM_ACK; index++) begin
        if (!lock_drive[NUM_TRK+index].loc.valid && entry < 0) entry = index;
      end
    end
    if (entry >= 0) begin
      lock_drive[NUM_TRK+entry] = lock_drive[trk];
      ack_line[entry]           = trk_line[trk];
      ack_written[entry]        = trk_written[trk];
      ack_timer[entry]          = $urandom_range(ack_hold_max);
      ack_hold_forever[entry]   = 1'b0;
      lock_drive[trk]           = '0;
      count_event("ack_handover");
    end else begin
      drop_lock(trk);
    end
    trk_state[trk] = TrkIdle;
  endfunction

  function automatic void drive();
    // Kill in the cycle after acceptance
    trk_dir_kill = 1'b0;
    if (accepted_now && kill_next) begin
      op_t op;
      op = inflight.pop_back();
      if (trace) $display("cycle %0d: kill %s", cycle_count, op_text(op));
      trk_dir_kill = 1'b1;
      kill_count++;
      set_inflight[int'(line_set(op.line))]--;
      trk_state[op.trk] = TrkWaiting;
      kill_next = 1'b0;
    end

    // Lock holds
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkLocked && !trk_hold_forever[index]) begin
        if (trk_timer[index] > 0) trk_timer[index]--;
        else complete_tracker(index);
      end
    end
    for (int index = 0; index < NUM_ACK; index++) begin
      if (lock_drive[NUM_TRK+index].loc.valid && !ack_hold_forever[index] &&
          ack_stage[index] == AckIdle) begin
        if (ack_timer[index] > 0) ack_timer[index]--;
        else drop_lock(NUM_TRK + index);
      end
    end
    for (int index = 0; index < NUM_LOCK; index++) trk_dir_lock[index] = lock_drive[index];

    // Slots as mhn_binv registers them
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      binv_dir_busy[slot]              = slots[slot].busy;
      binv_dir_pin[slot]               = '0;
      binv_dir_pin[slot].valid         = slots[slot].busy;
      binv_dir_pin[slot].loc.valid     = slots[slot].busy;
      binv_dir_pin[slot].loc.in_vic    = !slots[slot].in_place;
      binv_dir_pin[slot].loc.index     = $bits(binv_dir_pin[slot].loc.index)'(slots[slot].index);
      binv_dir_pin[slot].set           = set_idx_t'(slots[slot].set);
    end

    // Clears first, then replays, then new lookups
    trk_dir_req_valid = 1'b0;
    trk_dir_req       = '0;
    presented_trk     = -1;
    presented_slot    = -1;
    presented_ack     = -1;
    if (hold_port) return;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slots[slot].busy && !slots[slot].clear_sent && !slots[slot].clear_hold &&
          slots[slot].clear_due <= cycle_count && presented_slot < 0) begin
        presented_slot = slot;
      end
    end
    if (presented_slot >= 0) begin
      slot_t slot;
      slot = slots[presented_slot];
      trk_dir_req_valid       = 1'b1;
      trk_dir_req.op          = DIR_OP_CLEAR;
      trk_dir_req.trk         = trk_idx_t'(slot.owner);
      trk_dir_req.line        = slot.line;
      trk_dir_req.slot        = binv_idx_t'(presented_slot);
      trk_dir_req.loc.valid   = 1'b1;
      trk_dir_req.loc.in_vic  = !slot.in_place;
      trk_dir_req.loc.index   = $bits(trk_dir_req.loc.index)'(slot.index);
      trk_dir_req.owner_valid = slot.owner_valid;
      trk_dir_req.client_ack  = slot.owner_ack;
      return;
    end
    presented_ack = -1;
    for (int index = 0; index < NUM_ACK; index++) begin
      if (ack_stage[index] == AckWant && presented_ack < 0) presented_ack = index;
    end
    if (presented_ack >= 0) begin
      trk_dir_req_valid      = 1'b1;
      trk_dir_req.op         = DIR_OP_REINSTALL;
      trk_dir_req.trk        = trk_idx_t'(presented_ack);
      trk_dir_req.client_ack = 1'b1;
      trk_dir_req.line       = ack_line[presented_ack];
      trk_dir_req.state      = state_from_holders(ack_written[presented_ack]);
      return;
    end
    for (int pass = 0; pass < 2 && presented_trk < 0; pass++) begin
      for (int step = 0; step < NUM_TRK; step++) begin
        int index;
        index = (present_pointer + step) % NUM_TRK;
        if (trk_state[index] == TrkWaiting && trk_replay[index] == (pass == 0)) begin
          presented_trk = index;
          break;
        end
      end
    end
    if (presented_trk >= 0) begin
      present_pointer    = (presented_trk + 1) % NUM_TRK;
      trk_dir_req_valid  = 1'b1;
      trk_dir_req.op     = trk_reinstall[presented_trk] ? DIR_OP_REINSTALL : DIR_OP_LOOKUP;
      trk_dir_req.trk    = trk_idx_t'(presented_trk);
      trk_dir_req.state  = state_from_holders(trk_written[presented_trk]);
      trk_dir_req.opcode = trk_opcode[presented_trk];
      trk_dir_req.src_id = trk_src[presented_trk];
      trk_dir_req.line   = trk_line[presented_trk];
    end
  endfunction

  // ==========================================================================
  // Jobs
  // ==========================================================================

  function automatic line_t make_line(int set, int tag);
    return {tag_t'(tag), set_idx_t'(set)};
  endfunction

  function automatic int free_tracker();
    for (int index = 0; index < NUM_TRK; index++) begin
      if (trk_state[index] == TrkIdle) return index;
    end
    return -1;
  endfunction

  function automatic int idle_count();
    int count;
    count = 0;
    for (int index = 0; index < NUM_TRK; index++) count += int'(trk_state[index] == TrkIdle);
    return count;
  endfunction

  // Lines of the set, in its ways or victim entries, that nothing is using
  function automatic void known_lines(int set, ref line_t lines[$], ref holders_t holders[$]);
    lines.delete();
    holders.delete();
    for (int way = 0; way < NUM_WAYS; way++) begin
      line_t line;
      line = {model[set].ways[way].tag, set_idx_t'(set)};
      if (model[set].ways[way].valid && fault_kind[set][way] == 0 && !line_busy(line)) begin
        lines.push_back(line);
        holders.push_back(model[set].ways[way].holders);
      end
    end
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      if (victim.entries[entry].vstate == VicValid &&
          int'(line_set(victim.entries[entry].line)) == set &&
          !line_busy(victim.entries[entry].line)) begin
        lines.push_back(victim.entries[entry].line);
        holders.push_back(victim.entries[entry].holders);
      end
    end
  endfunction

  // One holder of a known line of the set, or -1. A coarse line gives a core
  // of one of its groups.
  function automatic int known_holder(int set, output line_t line);
    line_t    lines   [$];
    holders_t holders [$];
    int       pick;
    int       cores   [$];
    known_lines(set, lines, holders);
    if (lines.size() == 0) return -1;
    pick = $urandom_range(lines.size() - 1);
    line = lines[pick];
    for (int core = 0; core < 64; core++) begin
      if (holders[pick].fmt == FMT_COARSE ? holders[pick].groups[core/4] :
                                            holders[pick].cores[core]) begin
        cores.push_back(core);
      end
    end
    if (cores.size() == 0) return -1;
    return cores[$urandom_range(cores.size() - 1)];
  endfunction

  // A new job drops the lock of the previous one
  task automatic start_job(int trk, line_t line, req_op_e opcode, int source, bit hold);
    if (trk >= NUM_TRK) $fatal(1, "tracker %0d does not exist in this build", trk);
    drop_lock(trk);
    trk_line[trk]         = line;
    trk_opcode[trk]       = opcode;
    trk_src[trk]          = node_id_t'(source);
    trk_hold_forever[trk] = hold;
    trk_replay[trk]       = 1'b0;
    trk_last_result[trk]  = ResNone;
    trk_state[trk]        = TrkWaiting;
  endtask

  // Waits until the tracker has an answer that ends its lookup or parks it
  task automatic wait_tracker(int trk);
    int start;
    start = cycle_count;
    while (trk_state[trk] == TrkWaiting || trk_state[trk] == TrkInflight) begin
      cycle();
      if (cycle_count - start > WatchdogCycles) $fatal(1, "tracker %0d never finished", trk);
    end
  endtask

  // Last result and location of a tracker against what the test expects
  function automatic void expect_result(int trk, int result, int in_vic = -1, int index = -1);
    check_count++;
    if (result != ResNone && trk_last_result[trk] != result) begin
      fail($sformatf("tracker %0d: result %0d, the test expected %0d", trk, trk_last_result[trk],
                     result));
    end
    if (in_vic >= 0 && trk_last_in_vic[trk] != in_vic[0]) begin
      fail($sformatf("tracker %0d: in_vic %0d, the test expected %0d", trk, trk_last_in_vic[trk],
                     in_vic));
    end
    if (index >= 0 && trk_last_index[trk] != index) begin
      fail($sformatf("tracker %0d: index %0d, the test expected %0d", trk, trk_last_index[trk],
                     index));
    end
  endfunction

  task automatic run_op(int trk, line_t line, req_op_e opcode, int source, bit hold,
                        int result);
    start_job(trk, line, opcode, source, hold);
    wait_tracker(trk);
    if (result != ResNone) expect_result(trk, result);
  endtask

  // Waits for a later answer of a parked or waiting tracker
  task automatic await_answer(int trk, int result);
    int start;
    int responses;
    bit settled;
    start     = cycle_count;
    responses = trk_responses[trk];
    do begin
      cycle();
      if (cycle_count - start > WatchdogCycles) $fatal(1, "tracker %0d never answered", trk);
      settled = (trk_state[trk] != TrkWaiting) && (trk_state[trk] != TrkInflight);
      if (result == ResNone) settled &= (trk_responses[trk] != responses);
      else settled &= (trk_last_result[trk] == result);
    end while (!settled);
    expect_result(trk, result);
  endtask

  task automatic release_lock(int trk);
    trk_hold_forever[trk] = 1'b0;
    trk_timer[trk]        = 0;
  endtask

  task automatic release_all();
    for (int index = 0; index < NUM_TRK; index++) release_lock(index);
    for (int index = 0; index < NUM_ACK; index++) begin
      ack_hold_forever[index] = 1'b0;
      ack_timer[index]        = 0;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) slots[slot].clear_hold = 1'b0;
    hold_clears = 1'b0;
  endtask

  // Moves the lock of a tracker that holds one to a CompAck entry held until released
  task automatic hand_to_ack(int trk, int entry);
    if (!lock_drive[trk].loc.valid || lock_drive[NUM_TRK+entry].loc.valid) begin
      fail($sformatf("tracker %0d cannot hand its lock to entry %0d", trk, entry));
      return;
    end
    @(negedge clk);
    lock_drive[NUM_TRK+entry] = lock_drive[trk];
    ack_line[entry]           = trk_line[trk];
    ack_written[entry]        = trk_written[trk];
    ack_hold_forever[entry]   = 1'b1;
    lock_drive[trk]           = '0;
    trk_hold_forever[trk]     = 1'b0;
    trk_state[trk]            = TrkIdle;
    cycle();
  endtask

  task automatic release_ack(int entry);
    ack_hold_forever[entry] = 1'b0;
    ack_timer[entry]        = 0;
  endtask

  task automatic drain();
    int start;
    bit busy;
    start = cycle_count;
    do begin
      cycle();
      busy = 1'b0;
      for (int index = 0; index < NUM_TRK; index++) begin
        if (trk_state[index] != TrkIdle && trk_state[index] != TrkLocked) busy = 1'b1;
      end
      for (int slot = 0; slot < NUM_BINV; slot++) if (slots[slot].busy) busy = 1'b1;
      for (int index = 0; index < NUM_ACK; index++) if (ack_stage[index] != AckIdle) busy = 1'b1;
      if (inflight.size() > 0 || purge_running) busy = 1'b1;
      if (cycle_count - start > 40 * WatchdogCycles) $fatal(1, "drain did not finish");
    end while (busy);
    repeat (8) cycle();
  endtask

  // ==========================================================================
  // Fault injection through the backdoor
  // ==========================================================================

  // Flip bits of one entry, or write a spare format with good check bits
  task automatic inject(int set, int way, int kind);
    dir_row_t              row;
    bit       [CodedW-1:0] coded;
    while (!set_quiet(set)) cycle();
    if (fault_kind[set][way] != 0) return;
    read_row(set, row);
    coded = row.ways[way];
    case (kind)
      FaultSingle: coded[$urandom_range(CodedW-1)] ^= 1'b1;
      FaultDouble: begin
        int first;
        int second;
        first  = $urandom_range(CodedW - 1);
        second = (first + 1 + $urandom_range(CodedW - 2)) % CodedW;
        coded[first] ^= 1'b1;
        coded[second] ^= 1'b1;
      end
      default: begin
        entry_t entry;
        entry     = coded[ENTRY_DATA_W-1:0];
        entry.fmt = fmt_e'(3'(6 + $urandom_range(1)));
        coded     = {model_check(entry), entry};
      end
    endcase
    row.ways[way] = coded;
    write_row(set, row);
    if (trace) $display("cycle %0d: fault %0d in set %0d way %0d", cycle_count, kind, set, way);
    fault_kind[set][way] = kind;
    fault_raw[set][way]  = coded;
    set_touched[set]     = 1'b1;
  endtask

  // Deferred row checks of sets whose last write is done
  always @(negedge clk) begin
    if (engine_on && row_check_due.size() > 0 && row_check_due[0] <= cycle_count) begin
      int set;
      set = row_check_set.pop_front();
      void'(row_check_due.pop_front());
      if (set_inflight[set] == 0 && set_quiet_after[set] <= cycle_count) begin
        check_row(set);
      end
    end
  end

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  task automatic op(int trk, int set, int tag, req_op_e opcode, int source, bit hold = 1'b0,
                    int result = ResDone);
    run_op(trk, make_line(set, tag), opcode, source, hold, result);
  endtask

  task automatic start(int trk, int set, int tag, req_op_e opcode, int source);
    start_job(trk, make_line(set, tag), opcode, source, 1'b0);
  endtask

  function automatic void expect_event(string name);
    check_count++;
    if (event_total(name) == 0) fail($sformatf("the test never reached %s", name));
  endfunction

  // Valid victim line of a set, or a zero line when there is none
  function automatic bit victim_line(int set, output line_t line, output int entry);
    for (int index = 0; index < NUM_VIC; index++) begin
      if (victim.entries[index].vstate == VicValid &&
          int'(line_set(victim.entries[index].line)) == set &&
          !line_busy(victim.entries[index].line)) begin
        line  = victim.entries[index].line;
        entry = index;
        return 1'b1;
      end
    end
    line  = '0;
    entry = -1;
    return 1'b0;
  endfunction

  function automatic bit entry_locked(int entry);
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (lock_drive[index].loc.valid && lock_drive[index].loc.in_vic &&
          int'(lock_drive[index].loc.index) == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int only_core(holders_t holders);
    for (int core = 0; core < 64; core++) if (holders.cores[core]) return core;
    return -1;
  endfunction

  function automatic int free_entries();
    int count;
    count = 0;
    for (int entry = 0; entry < NUM_VIC; entry++) count += int'(victim.entries[entry].vstate == VicFree);
    return count;
  endfunction

  task automatic set_enable(bit value);
    @(negedge clk);
    csr_dir_victim_enable = value;
    cycle();
  endtask

  // Fills the ways of a set and then the victim directory with lines of it
  task automatic fill(int trk, int set, int first_tag, int lines);
    for (int index = 0; index < lines; index++) begin
      op(trk, set, first_tag + index, REQ_READ_SHARED, index % 64);
    end
  endtask

  task automatic test_flows();
    int set;
    set = 5;
    $display("flows: one set through the flow table");
    op(0, set, 100, REQ_READ_SHARED, 3);
    op(0, set, 100, REQ_READ_SHARED, 9);
    op(0, set, 100, REQ_READ_SHARED, 12);
    op(0, set, 100, REQ_READ_SHARED, 12);
    op(0, set, 100, REQ_READ_SHARED, 40);
    op(0, set, 100, REQ_READ_SHARED, 41);
    op(0, set, 100, REQ_EVICT, 40);
    op(0, set, 100, REQ_READ_UNIQUE, 5);
    op(0, set, 100, REQ_READ_SHARED, 5);
    op(0, set, 100, REQ_CLEAN_UNIQUE, 6);
    op(0, set, 100, REQ_EVICT, 7);
    op(0, set, 100, REQ_WRITE_BACK_FULL, 6);
    op(0, set, 101, REQ_READ_ONCE, 64);
    op(0, set, 101, REQ_MAKE_UNIQUE, 20);
    op(0, set, 101, REQ_READ_ONCE, 65);
    op(0, set, 101, REQ_WRITE_UNIQUE_PTL, 66);
    op(0, set, 102, REQ_READ_SHARED, 30);
    op(0, set, 102, REQ_READ_SHARED, 31);
    op(0, set, 102, REQ_EVICT, 30);
    op(0, set, 102, REQ_EVICT, 31);
    op(0, set, 103, REQ_READ_SHARED, 1);
    op(0, set, 103, REQ_ATOMIC_SWAP, 67);
    op(0, set, 104, REQ_WRITE_UNIQUE_FULL, 68);
    op(0, set, 104, REQ_EVICT, 2);
    op(0, set, 104, REQ_READ_UNIQUE, 2);
    op(0, set, 104, REQ_ATOMIC_LOAD, 69);
    op(0, set, 105, REQ_READ_SHARED, 8);
    op(0, set, 105, REQ_READ_SHARED, 9);
    op(0, set, 105, REQ_READ_SHARED, 10);
    op(0, set, 105, REQ_WRITE_BACK_FULL, 9);
    op(0, set, 105, REQ_READ_SHARED, 44);
    op(0, set, 105, REQ_ATOMIC_COMPARE, 70);
    op(0, set, 105, REQ_ATOMIC_STORE, 71);
  endtask

  // Requests offered in consecutive cycles
  task automatic test_back_to_back();
    $display("back to back: same set, other sets and kills");
    for (int index = 0; index < 8; index++) start(index, 17, 400 + index, REQ_READ_SHARED, index);
    drain();
    for (int index = 0; index < 8; index++) start(index, 20 + index, 400, REQ_READ_UNIQUE, 10 + index);
    drain();
    for (int index = 0; index < 8; index++) start(index, 17 + (index % 2), 400 + index, REQ_EVICT, index);
    drain();
    kill_percent = 50;
    for (int index = 0; index < 12; index++) start(index, 30 + (index % 3), 500 + index, REQ_READ_SHARED, index);
    drain();
    kill_percent = 0;
  endtask

  // Lookups to distinct sets offered every cycle
  task automatic test_stream();
    int  count;
    real rate;
    count = 2 * NUM_TRK;
    $display("stream: %0d lookups to distinct sets", count);
    first_accept_cycle = -1;
    accepted_count = 0;
    lock_hold_max = 0;
    for (int index = 0; index < count; index++) begin
      if (index == NUM_TRK) begin
        drain();
        first_accept_cycle = -1;
        accepted_count = 0;
      end
      start_job(index % NUM_TRK, make_line(64 + index, 600), REQ_READ_SHARED, index % 64, 1'b0);
    end
    drain();
    rate = real'(accepted_count) / real'(last_accept_cycle - first_accept_cycle + 1);
    $display("stream: %0d lookups accepted in %0d cycles, %0.3f a cycle", accepted_count,
             last_accept_cycle - first_accept_cycle + 1, rate);
    if (accepted_count != NUM_TRK || rate < 0.49) begin
      fail("lookups of distinct sets were not accepted every other cycle");
    end
    lock_hold_max = 40;
  endtask

  // Replacement, demotion, promotion, update in place, freeing and refill
  task automatic test_replace();
    int       set;
    int       entry;
    int       way;
    int       core;
    line_t    line;
    line_t    held;
    bit       found;
    set = 7;
    $display("replace: demotion, promotion and refill in set %0d", set);
    fill(0, set, 100, NUM_WAYS);
    op(0, set, 116, REQ_READ_SHARED, 16);
    expect_event("demote");
    found = victim_line(set, line, entry);
    if (!found) fail("no demoted line");
    run_op(1, line, REQ_READ_SHARED, 20, 1'b0, ResDone);
    expect_event("promote_swap");

    $display("replace: the last holder evicts a line, a victim entry refills its way");
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (model[set].ways[index].holders.fmt == FMT_EX) begin
        way = index;
        break;
      end
    end
    core = only_core(model[set].ways[way].holders);
    run_op(2, {model[set].ways[way].tag, set_idx_t'(set)}, REQ_EVICT, core, 1'b0, ResDone);
    expect_event("refill");

    $display("replace: every way locked, misses and hits stay in the victim directory");
    for (int index = 0; index < NUM_WAYS; index++) begin
      run_op(10 + index, {model[set].ways[index].tag, set_idx_t'(set)}, REQ_READ_SHARED, 30,
             1'b1, ResDone);
    end
    op(30, set, 130, REQ_READ_UNIQUE, 31, 1'b1);
    expect_result(30, ResDone, 1);
    held = make_line(set, 130);
    op(31, set, 131, REQ_READ_SHARED, 32);
    expect_result(31, ResDone, 1);
    op(31, set, 131, REQ_READ_SHARED, 33);
    expect_result(31, ResDone, 1);
    expect_event("victim_insert");
    expect_event("victim_update");

    $display("replace: an I/O write frees a victim entry");
    run_op(31, make_line(set, 131), REQ_WRITE_UNIQUE_FULL, 65, 1'b0, ResDone);
    expect_event("victim_free");

    $display("replace: a free way is not refilled from a locked entry, then takes a promotion");
    release_lock(10);
    repeat (3) cycle();
    run_op(10, {model[set].ways[0].tag, set_idx_t'(set)}, REQ_WRITE_UNIQUE_FULL, 64, 1'b0,
           ResDone);
    release_lock(30);
    repeat (3) cycle();
    run_op(30, held, REQ_READ_SHARED, 34, 1'b0, ResDone);
    expect_event("promote_free");
    release_all();
    drain();

    $display("replace: a promotion into a set whose PLRU way is locked");
    set = 8;
    fill(0, set, 200, NUM_WAYS + 2);
    // Lock one way, then touch every other way so that the PLRU points at it
    run_op(1, {model[set].ways[3].tag, set_idx_t'(set)}, REQ_READ_SHARED, 40, 1'b1, ResDone);
    hand_to_ack(1, 0);
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (index != 3) run_op(2, {model[set].ways[index].tag, set_idx_t'(set)}, REQ_READ_SHARED, 41,
                             1'b0, ResDone);
    end
    found = victim_line(set, line, entry);
    if (!found) fail("no demoted line");
    run_op(3, line, REQ_READ_SHARED, 42, 1'b0, ResDone);
    expect_event("plru_turned");
    if (trk_last_index[3] == 3) fail("the promotion took the locked way");
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // Back-invalidation of victim entries, slots, owners and waits
  task automatic test_binv();
    int    set;
    line_t line;
    set = 11;
    $display("binv: fill set %0d and all %0d victim entries", set, NUM_VIC);
    fill(0, set, 1000, NUM_WAYS + NUM_VIC);
    if (free_entries() != 0) fail("the victim directory is not full");
    hold_clears = 1'b1;

    op(1, set, 2000, REQ_READ_SHARED, 1, 1'b0, ResParkOwner);
    expect_event("binv_victim");
    if (trk_last_slot[1] != 0) fail("the first back-invalidation did not take slot 0");
    line = slots[0].line;
    run_op(2, line, REQ_READ_SHARED, 2, 1'b0, ResWait);
    expect_event("wait_draining");

    $display("binv: every slot busy, then a miss parks without a slot");
    for (int index = 1; index < NUM_BINV; index++) begin
      op(2 + index, set, 2000 + index, REQ_READ_UNIQUE, index, 1'b0, ResParkOwner);
    end
    op(20, set, 2100, REQ_READ_SHARED, 9, 1'b0, ResPark);
    expect_event("park_no_slot");

    $display("binv: slot 3 finishes, its owner replays into the kept entry");
    slots[3].clear_hold = 1'b0;
    await_answer(5, ResDone);
    expect_event("cleared_victim");
    if (trk_last_in_vic[5]) fail("owner 5 did not demote into the kept entry");
    await_answer(20, ResParkOwner);
    if (trk_last_slot[20] != 3) fail("the woken miss did not take slot 3");

    $display("binv: the waiting lookup replays after slot 0");
    slots[0].clear_hold = 1'b0;
    await_answer(2, ResNone);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // Locks on ways and victim entries, and entries matched in flight
  task automatic test_locks();
    int    first_set;
    int    second_set;
    int    spare;
    int    entry;
    line_t line;
    first_set  = 21;
    second_set = 22;
    spare      = 23;
    $display("locks: two demotions back to back into the last free entry");
    fill(0, first_set, 3000, NUM_WAYS);
    fill(0, second_set, 3100, NUM_WAYS);
    fill(0, spare, 3200, NUM_WAYS + NUM_VIC - 1);
    if (free_entries() != 1) fail("not exactly one free victim entry");
    hold_clears = 1'b1;
    start(1, first_set, 3050, REQ_READ_SHARED, 1);
    start(2, second_set, 3150, REQ_READ_SHARED, 2);
    wait_tracker(1);
    wait_tracker(2);
    expect_result(1, ResDone);
    expect_result(2, ResParkOwner);
    if (free_entries() != 0) fail("the last free entry was not taken");

    $display("locks: a victim hit in flight keeps its entry from the back-invalidation");
    begin
      bit [63:0] candidates;
      candidates = '0;
      for (int index = 0; index < NUM_VIC; index++) begin
        candidates[index] = (victim.entries[index].vstate == VicValid) && !entry_locked(index);
      end
      entry = tree_walk(victim.plru, NUM_VIC, candidates);
    end
    line = victim.entries[entry].line;
    start(3, first_set, 3051, REQ_READ_SHARED, 3);
    start_job(4, line, REQ_READ_SHARED, 4, 1'b0);
    wait_tracker(3);
    wait_tracker(4);
    expect_result(3, ResParkOwner);
    expect_event("inflight_lock");
    if (slots[trk_last_slot[3]].index == entry) fail("the back-invalidation took an entry matched in flight");
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // A corrected row takes a second pass in D2, and the lookup behind it must
  // decide on the state that the corrected operation commits
  task automatic test_stall();
    int first_set;
    int second_set;
    int spare;
    first_set  = 51;
    second_set = 52;
    spare      = 53;
    $display("stall: two demotions behind a corrected row");
    // The second lookup is held in D2 while the corrected row commits
    fill(0, first_set, 5000, NUM_WAYS);
    fill(0, second_set, 5100, NUM_WAYS);
    inject(first_set, 0, FaultSingle);
    start(1, first_set, 5050, REQ_READ_SHARED, 1);
    start(2, second_set, 5150, REQ_READ_SHARED, 2);
    wait_tracker(1);
    wait_tracker(2);
    expect_result(1, ResDone, 0);
    expect_result(2, ResDone, 0);
    expect_event("cancel_behind_corrected");
    drain();

    $display("stall: an entry freed behind a corrected row is used by the next miss");
    fill(0, spare, 5200, NUM_WAYS + free_entries());
    if (free_entries() != 0) fail("the victim directory is not full");
    begin
      line_t line;
      int    entry;
      if (!victim_line(spare, line, entry)) fail("no victim line");
      inject(spare, 0, FaultSingle);
      start_job(1, line, REQ_WRITE_UNIQUE_FULL, 64, 1'b0);
      start(2, second_set, 5151, REQ_READ_SHARED, 2);
      wait_tracker(1);
      wait_tracker(2);
      expect_result(1, ResDone);
      expect_result(2, ResDone, 0);
    end
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // Back-invalidations started by operations whose row is corrected, so that
  // the start and its counter pulse come in the second D3 cycle
  task automatic test_binv_corrected();
    int set;
    set = 57;
    $display("binv corrected: a full set and victim directory, then a corrected miss");
    fill(0, set, 1000, NUM_WAYS + free_entries());
    if (free_entries() != 0) fail("the victim directory is not full");
    hold_clears = 1'b1;
    for (int index = 0; index < 3; index++) begin
      inject(set, index, FaultSingle);
      op(1 + index, set, 3000 + index, REQ_READ_SHARED, index, 1'b0, ResParkOwner);
    end
    $display("binv corrected: a corrected miss right behind another lookup");
    inject(set, 5, FaultSingle);
    start(4, set + 1, 3100, REQ_READ_SHARED, 4);
    start(5, set, 3101, REQ_READ_SHARED, 5);
    wait_tracker(4);
    wait_tracker(5);
    release_all();
    drain();

    $display("binv corrected: victim directory off, in-place starts from corrected rows");
    set_enable(1'b0);
    hold_clears = 1'b1;
    for (int index = 0; index < 3; index++) begin
      inject(set, 8 + index, FaultSingle);
      op(6 + index, set, 3200 + index, REQ_READ_SHARED, index, 1'b0, ResParkOwner);
    end
    set_enable(1'b1);
    release_all();
    drain();
    expect_event("binv_victim");
    expect_event("binv_in_place");
    check_rows(1'b1);
  endtask

  // A corrected miss accepted two cycles after the clear of a victim entry
  // that is kept for its owner. The entry is then only known from the claim
  // of the clear, and it must stay kept through the extra D3 cycle.
  task automatic test_claim_corrected();
    int first_set;
    int second_set;
    first_set  = 61;
    second_set = 62;
    $display("claim corrected: both sets full, the victim directory full");
    fill(0, second_set, 1000, NUM_WAYS);
    fill(0, first_set, 1000, NUM_WAYS + free_entries());
    if (free_entries() != 0) fail("the victim directory is not full");
    hold_clears = 1'b1;
    op(1, first_set, 3000, REQ_READ_SHARED, 1, 1'b0, ResParkOwner);
    inject(second_set, 0, FaultSingle);
    $display("claim corrected: the clear and a corrected miss two cycles apart");
    @(negedge clk);
    slots[0].clear_hold = 1'b0;
    slots[0].clear_due  = 0;
    hold_clears         = 1'b0;
    start_job(2, make_line(second_set, 3100), REQ_READ_SHARED, 2, 1'b0);
    wait_tracker(2);
    await_answer(1, ResDone);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // Two misses in full sets of neighbouring sets, back to back, with one
  // free victim entry. The second miss sees the entry free in D2 while the
  // first claims it in D3, once with a plain row and once with a corrected
  // one. Then two misses on sets of one bank, back to back.
  task automatic test_claim_pair();
    int spare;
    spare = 'h30;
    for (int pass = 0; pass < 2; pass++) begin
      int first_set;
      int second_set;
      first_set  = 'h20 + 2 * pass;
      second_set = first_set + 1;
      $display("claim pair: last free victim entry, second row %s",
               pass == 0 ? "plain" : "corrected");
      fill(0, first_set, 6000, NUM_WAYS);
      fill(0, second_set, 6000, NUM_WAYS);
      if (free_entries() > 1) fill(0, spare, 7000 + 100 * pass, NUM_WAYS + free_entries() - 1);
      while (free_entries() == 0) begin
        line_t line;
        int    entry;
        if (!victim_line(spare, line, entry)) fail("no victim line of the spare set");
        run_op(0, line, REQ_EVICT, only_core(victim.entries[entry].holders), 1'b0, ResDone);
      end
      if (free_entries() != 1) fail("the victim directory does not have exactly one free entry");
      if (pass == 1) inject(second_set, 0, FaultSingle);
      start(1, first_set, 6050, REQ_READ_SHARED, 1);
      start(2, second_set, 6050, REQ_READ_SHARED, 2);
      wait_tracker(1);
      wait_tracker(2);
      expect_result(1, ResDone, 0);
      check_victim();
      release_all();
      drain();
      check_rows(1'b1);
      check_victim();
    end

    $display("claim pair: two misses on sets of one bank");
    fill(0, 'h24, 6000, NUM_WAYS - 1);
    fill(0, 'h2c, 6000, NUM_WAYS - 1);
    start(1, 'h24, 6050, REQ_READ_SHARED, 1);
    start(2, 'h2c, 6050, REQ_READ_SHARED, 2);
    wait_tracker(1);
    wait_tracker(2);
    expect_result(1, ResDone, 0);
    expect_result(2, ResDone, 0);
    release_all();
    drain();
    check_rows(1'b1);
    check_victim();
  endtask

  // Victim directory disabled: in-place back-invalidation, pins and clears
  task automatic test_disabled();
    int    set;
    int    way;
    int    entry;
    line_t line;
    set = 31;
    $display("disabled: lines in the victim directory before the enable drops");
    fill(0, set, 4000, NUM_WAYS + 4);
    set_enable(1'b0);
    hold_clears = 1'b1;

    $display("disabled: a miss back-invalidates a way in place");
    op(1, set, 4100, REQ_READ_SHARED, 1, 1'b0, ResParkOwner);
    expect_event("binv_in_place");
    way  = slots[0].index;
    line = slots[0].line;
    run_op(2, line, REQ_READ_SHARED, 2, 1'b0, ResWait);
    expect_event("wait_pinned");
    op(3, set, 4101, REQ_READ_SHARED, 3, 1'b0, ResParkOwner);
    if (slots[1].index == way) fail("a pinned way was chosen again");

    $display("disabled: a victim hit with no free way back-invalidates the swap way");
    if (!victim_line(set, line, entry)) fail("no victim line");
    run_op(4, line, REQ_READ_SHARED, 4, 1'b0, ResParkOwner);
    expect_event("promote_blocked");

    $display("disabled: the clears free the ways for their owners");
    release_all();
    await_answer(1, ResDone);
    if (trk_last_in_vic[1] || trk_last_index[1] != way) fail("owner 1 did not get its way");
    drain();
    expect_event("cleared_way");
    expect_event("promote_free");

    $display("disabled: existing entries leave by refill and invalidation");
    if (victim_line(set, line, entry)) run_op(5, line, REQ_WRITE_UNIQUE_FULL, 64, 1'b0, ResDone);
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (model[set].ways[index].holders.fmt == FMT_EX) begin
        run_op(6, {model[set].ways[index].tag, set_idx_t'(set)}, REQ_EVICT,
               only_core(model[set].ways[index].holders), 1'b0, ResDone);
        break;
      end
    end
    drain();

    $display("disabled: the enable returns while in-place back-invalidations run");
    hold_clears = 1'b1;
    fill(0, set + 1, 4200, NUM_WAYS);
    op(7, set + 1, 4300, REQ_READ_SHARED, 7, 1'b0, ResParkOwner);
    set_enable(1'b1);
    op(8, set + 1, 4301, REQ_READ_SHARED, 8, 1'b0, ResDone);
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // Retires half of a set and locks the rest, then puts eight lines of it
  // straight into victim entries whose locks go to CompAck entries
  task automatic lock_half_of_victim(int set);
    if (NUM_VIC != 16 || NUM_BINV != 8 || NUM_ACK < 8) begin
      $fatal(1, "needs the layout build");
    end
    $display("retire half of set %0d and lock the rest", set);
    for (int way = NUM_WAYS / 2; way < NUM_WAYS; way++) inject(set, way, FaultDouble);
    for (int index = 0; index < NUM_WAYS / 2; index++) op(index, set, 300 + index, REQ_READ_SHARED, index, 1'b1);
    if (retired_set.size() != NUM_RETIRE) fail("ways were not retired");
    $display("eight lines go straight into entries and hand their locks over");
    for (int index = 0; index < 8; index++) begin
      op(8 + index, set, 310 + index, REQ_READ_SHARED, 8 + index, 1'b1);
      expect_result(8 + index, ResDone, 1);
      hand_to_ack(8 + index, index);
    end
  endtask

  // Layout build only (16 entries, 8 slots). Eight entries drain, one in each
  // slot, and CompAck entries lock the other eight. No build has as many slots
  // as entries, so this is the nearest to every entry draining: a miss that
  // needs an entry then parks with no back-invalidation.
  task automatic test_full_pnr();
    int set_a;
    int set_b;
    set_a = 40;
    set_b = 41;
    lock_half_of_victim(set_a);
    $display("full: the other eight entries take lines of set %0d", set_b);
    fill(8, set_b, 400, NUM_WAYS + 8);
    if (free_entries() != 0) fail("the victim directory is not full");
    hold_clears = 1'b1;
    for (int index = 0; index < 8; index++) op(8 + index, set_b, 430 + index, REQ_READ_SHARED, 20 + index, 1'b0, ResParkOwner);

    $display("full: every entry draining or locked, a miss parks without a slot");
    release_lock(0);
    repeat (4) cycle();
    op(0, set_a, 320, REQ_READ_SHARED, 40, 1'b0, ResPark);
    expect_event("park_no_entry");
    release_all();
    for (int index = 0; index < 8; index++) release_ack(index);
    drain();
    check_rows(1'b1);
  endtask

  // Layout build only. One valid entry is left that is neither locked nor
  // draining. A miss parks because the lookup behind it is for that entry's
  // line, and that lookup then frees the entry. That DONE is the wake event
  // that lets the parked miss repeat its lookup.
  task automatic test_wake_pnr();
    int    set_a;
    int    set_b;
    int    set_c;
    line_t line;
    int    entry;
    set_a = 42;
    set_b = 43;
    set_c = 44;
    lock_half_of_victim(set_a);
    fill(8, set_b, 400, NUM_WAYS + 8);
    fill(8, set_c, 500, NUM_WAYS);
    hold_clears = 1'b1;
    for (int index = 0; index < 7; index++) op(8 + index, set_b, 430 + index, REQ_READ_SHARED, 20 + index, 1'b0, ResParkOwner);
    if (!victim_line(set_b, line, entry)) fail("no victim line left");
    release_lock(0);
    repeat (4) cycle();

    $display("wake: a miss, then an I/O write of the last candidate's line");
    start(0, set_c, 540, REQ_READ_SHARED, 40);
    while (trk_state[0] != TrkInflight) cycle();
    start_job(15, line, REQ_WRITE_UNIQUE_FULL, 64, 1'b0);
    wait_tracker(0);
    wait_tracker(15);
    expect_result(0, ResPark);
    expect_result(15, ResDone);
    expect_event("park_no_entry");
    $display("wake: the entry is free, the parked miss must repeat its lookup");
    await_answer(0, ResDone);
    release_all();
    for (int index = 0; index < 8; index++) release_ack(index);
    drain();
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // Fault tests
  // ==========================================================================

  task automatic test_ecc();
    int set;
    $display("ecc: corrected and uncorrectable entries");

    // Correctable: the line still hits and the row is written back clean
    set = 40;
    op(0, set, 700, REQ_READ_SHARED, 3);
    op(0, set, 701, REQ_READ_SHARED, 4);
    inject(set, 0, FaultSingle);
    inject(set, 1, FaultSingle);
    inject(set, 7, FaultSingle);
    op(0, set, 700, REQ_READ_SHARED, 5);
    op(0, set, 701, REQ_READ_SHARED, 6);
    drain();
    check_rows(1'b1);

    // Uncorrectable: the line is lost, reported and its way retired
    set = 41;
    op(0, set, 710, REQ_READ_SHARED, 3);
    op(0, set, 711, REQ_READ_SHARED, 4);
    op(0, set, 712, REQ_READ_SHARED, 5);
    inject(set, 1, FaultDouble);
    op(0, set, 711, REQ_READ_SHARED, 6);
    op(0, set, 713, REQ_READ_SHARED, 7);
    op(0, set, 714, REQ_READ_SHARED, 7);
    drain();
    check_rows(1'b1);

    // Bad ways are retired before the next lookup of the set is read
    set = 46;
    for (int way = 0; way < 6; way++) op(0, set, 740 + way, REQ_READ_SHARED, way);
    inject(set, 1, FaultDouble);
    inject(set, 2, FaultDouble);
    inject(set, 3, FaultReserved);
    start(0, set, 750, REQ_READ_SHARED, 1);
    start(1, set, 751, REQ_READ_SHARED, 1);
    start(2, set, 752, REQ_READ_SHARED, 1);
    drain();
    check_rows(1'b1);

    // Spare format and several bad entries in one row
    set = 42;
    for (int way = 0; way < 6; way++) op(0, set, 720 + way, REQ_READ_UNIQUE, way);
    inject(set, 2, FaultReserved);
    inject(set, 3, FaultDouble);
    inject(set, 5, FaultDouble);
    inject(set, 9, FaultDouble);
    inject(set, 4, FaultSingle);
    op(0, set, 724, REQ_READ_SHARED, 9);
    drain();
    check_rows(1'b1);

    // Two bad rows read back to back, so both reports are queued
    inject(43, 0, FaultDouble);
    inject(43, 1, FaultDouble);
    inject(43, 2, FaultDouble);
    inject(44, 3, FaultDouble);
    inject(44, 6, FaultSingle);
    start(0, 43, 730, REQ_READ_SHARED, 1);
    start(1, 44, 730, REQ_READ_SHARED, 1);
    drain();
    check_rows(1'b1);

    // Three rows with many bad entries offered together
    for (int index = 0; index < 3; index++) begin
      for (int way = 0; way < NUM_WAYS; way += 2) inject(60 + index, way, FaultDouble);
      start(index, 60 + index, 760, REQ_READ_SHARED, 1);
    end
    drain();
    check_rows(1'b1);

    // A corrected row under full locks: the miss goes to a victim entry and
    // the corrected row is still written
    set = 45;
    for (int way = 0; way < NUM_WAYS; way++) op(way, set, 800 + way, REQ_READ_SHARED, way, 1'b1);
    inject(set, 3, FaultSingle);
    op(NUM_WAYS, set, 900, REQ_READ_SHARED, 60);
    expect_result(NUM_WAYS, ResDone, 1);
    repeat (4) cycle();
    check_rows(1'b1);
    inject(set, 12, FaultDouble);
    op(NUM_WAYS, set, 900, REQ_READ_SHARED, 61);
    release_all();
    drain();
    check_rows(1'b1);

    // Past eight retired ways the table is full and ways stay in service
    for (int index = 0; index < 6; index++) begin
      inject(50 + index, index, FaultDouble);
      op(0, 50 + index, 950, REQ_READ_SHARED, 1);
    end
    for (int index = 0; index < 4; index++) op(0, 50 + index, 951, REQ_READ_SHARED, 2);
    drain();
    check_rows(1'b1);
    check_count++;
    if (retired_set.size() != NUM_RETIRE) begin
      fail($sformatf("%0d retired ways, expected %0d", retired_set.size(), NUM_RETIRE));
    end
  endtask

  // ==========================================================================
  // Purge tests
  // ==========================================================================

  localparam int PurgeCore = 5;
  localparam int OtherCore = 9;
  localparam int ThirdCore = 13;

  // Builds one line with a given sharer pattern around the purged core:
  // EX(C), SH2(C,D), SH3(D,C,E), SH1(C), COARSE over C's group, EX(D)
  task automatic make_pattern_line(int trk, int set, int tag, int kind);
    case (kind % 6)
      0: op(trk, set, tag, REQ_READ_SHARED, PurgeCore);
      1: begin
        op(trk, set, tag, REQ_READ_SHARED, PurgeCore);
        op(trk, set, tag, REQ_READ_SHARED, OtherCore);
      end
      2: begin
        op(trk, set, tag, REQ_READ_SHARED, OtherCore);
        op(trk, set, tag, REQ_READ_SHARED, PurgeCore);
        op(trk, set, tag, REQ_READ_SHARED, ThirdCore);
      end
      3: begin
        op(trk, set, tag, REQ_READ_SHARED, OtherCore);
        op(trk, set, tag, REQ_READ_SHARED, PurgeCore);
        op(trk, set, tag, REQ_EVICT, OtherCore);
      end
      4: begin
        op(trk, set, tag, REQ_READ_SHARED, 0);
        op(trk, set, tag, REQ_READ_SHARED, 20);
        op(trk, set, tag, REQ_READ_SHARED, 40);
        op(trk, set, tag, REQ_READ_SHARED, PurgeCore);
      end
      default: op(trk, set, tag, REQ_READ_SHARED, OtherCore);
    endcase
  endtask

  task automatic test_purge();
    int set_a;
    int set_b;
    int set_c;
    int set_d;
    int set_e;
    set_e = 204 % NUM_SETS;
    set_a = 200 % NUM_SETS;
    set_b = 201 % NUM_SETS;
    set_c = 202 % NUM_SETS;
    set_d = 203 % NUM_SETS;
    $display("purge: a start during the scrub is refused");
    reset_and_scrub(3, 1'b0, 1'b1);

    $display("purge: ways and victim entries of set %0d in every format", set_a);
    for (int tag = 0; tag < NUM_WAYS + 6; tag++) make_pattern_line(0, set_a, 100 + tag, tag);
    op(1, set_a, 130, REQ_READ_UNIQUE, PurgeCore, 1'b1);
    $display("purge: set %0d, whose lowest victim entry keeps a holder", set_d);
    for (int tag = 0; tag < NUM_WAYS + 4; tag++) make_pattern_line(0, set_d, 100 + tag, tag + 5);

    $display("purge: set %0d, whose lowest victim entry is emptied", set_e);
    for (int tag = 0; tag <= NUM_WAYS; tag++) make_pattern_line(0, set_e, 100 + tag, 0);

    $display("purge: draining entries");
    fill(0, set_c, 400, NUM_WAYS);
    for (int index = 0; free_entries() > 0; index++) begin
      make_pattern_line(0, set_c, 500 + index, index % 4);
    end
    hold_clears = 1'b1;
    for (int index = 0; index < NUM_BINV / 2; index++) begin
      op(2 + index, set_c, 600 + index, REQ_READ_SHARED, 1, 1'b0, ResParkOwner);
    end

    $display("purge: a way pinned in place in set %0d", set_b);
    for (int tag = 0; tag < NUM_WAYS; tag++) make_pattern_line(0, set_b, 100 + tag, tag % 4);
    set_enable(1'b0);
    op(10, set_b, 700, REQ_READ_SHARED, 1, 1'b0, ResParkOwner);

    $display("purge: core %0d", PurgeCore);
    start_purge(PurgeCore);
    repeat (20) cycle();
    check_status();
    $display("purge: a second start and a new target while it runs");
    start_purge(OtherCore);
    wait_purge();
    check_purged(PurgeCore);
    check_victim();
    check_rows(1'b1);
    expect_event("purge_free_way");
    expect_event("purge_shrink_way");
    expect_event("purge_free_entry");
    expect_event("purge_shrink_entry");
    expect_event("purge_keep_coarse");
    expect_event("purge_skip_pinned");
    expect_event("purge_skip_draining");
    expect_event("purge_free_locked_way");
    expect_event("purge_refill");
    expect_event("purge_candidate_emptied");
    expect_event("purge_refused_busy");

    $display("purge: back-invalidations finish, then core %0d", OtherCore);
    set_enable(1'b1);
    release_all();
    drain();
    start_purge(OtherCore);
    wait_purge();
    check_purged(OtherCore);
    drain();
    check_rows(1'b1);
  endtask

  // Traffic from every core, then the purged core stops and the purge runs
  // under lookups from the others, which hold the port whenever they can
  task automatic test_purge_random(int operations, int hot_sets);
    int core;
    core        = $urandom_range(63);
    fault_kinds = 1;
    focus_core  = core;
    $display("purge random: warm-up around core %0d", core);
    test_random(operations / 2, hot_sets, 1'b1, 1'b0);
    focus_core   = -1;
    offline_core = core;
    for (int index = 0; index < NUM_TRK; index++) begin
      while (trk_state[index] != TrkIdle && trk_state[index] != TrkLocked &&
             int'(trk_src[index]) == core) cycle();
    end
    fork
      test_random(100 * operations, hot_sets, 1'b1, 1'b0);
      begin
        start_purge(core);
        wait_purge();
        check_purged(core);
        traffic_stop = 1'b1;
      end
    join
    traffic_stop = 1'b0;
    if (purge_most_waited < PurgeShare - 1) begin
      $display("purge random: the purge never waited behind %0d grants", PurgeShare - 1);
    end
    kill_percent = 0;
    drain();
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // Re-install tests
  // ==========================================================================

  // Breaks the way that a tracker holds, and lets a lookup of another line of
  // the set find it
  task automatic lose_way(int holder, int finder, int set, int tag, req_op_e opcode, int source);
    int way;
    way = int'(lock_drive[holder].loc.index);
    if (!lock_drive[holder].loc.valid || lock_drive[holder].loc.in_vic) begin
      fail($sformatf("tracker %0d holds no way", holder));
      return;
    end
    inject(set, way, FaultDouble);
    op(finder, set, tag, opcode, source, 1'b0, ResNone);
  endtask

  // The line of a client is where its lock points, with the state it wrote
  function automatic void check_tracked(int client, line_t line, holders_t written);
    int index;
    int set;
    check_count++;
    index = int'(lock_drive[client].loc.index);
    set   = int'(line_set(line));
    if (!lock_drive[client].loc.valid) begin
      fail($sformatf("client %0d holds no location for line %h", client, line));
    end else if (lock_drive[client].loc.in_vic) begin
      if (victim.entries[index].vstate != VicValid || victim.entries[index].line != line ||
          !holders_equal(victim.entries[index].holders, written)) begin
        fail($sformatf("line %h of client %0d is not in entry %0d", line, client, index));
      end
    end else if (!model[set].ways[index].valid || model[set].ways[index].tag != line_tag(line) ||
                 !holders_equal(model[set].ways[index].holders, written)) begin
      fail($sformatf("line %h of client %0d is not in way %0d", line, client, index));
    end
  endfunction

  task automatic await_reinstall(int trk);
    int start;
    start = cycle_count;
    do begin
      cycle();
      if (cycle_count - start > WatchdogCycles) $fatal(1, "tracker %0d never re-installed", trk);
    end while (trk_reinstall[trk] || trk_state[trk] != TrkLocked);
    check_tracked(trk, trk_line[trk], trk_written[trk]);
  endtask

  task automatic test_reinstall();
    int    set;
    int    way;
    int    lost_before;
    reinstall_on = 1'b1;

    set = 300;
    $display("reinstall: a free way in set %0d", set);
    for (int tag = 0; tag < 3; tag++) op(0, set, 100 + tag, REQ_READ_SHARED, tag);
    op(5, set, 101, REQ_READ_SHARED, 7, 1'b1);
    way = int'(lock_drive[5].loc.index);
    lost_before = lost_count;
    lose_way(5, 6, set, 120, REQ_READ_SHARED, 8);
    await_reinstall(5);
    if (lost_count != lost_before + 1) fail("no lost entry reported");
    expect_result(5, ResDone, 0);
    if (trk_last_index[5] == way) fail("the re-install took its retired way");
    release_all();
    drain();
    check_rows(1'b1);

    set = 301;
    $display("reinstall: a full set, with demotion");
    fill(0, set, 100, NUM_WAYS);
    op(7, set, 105, REQ_READ_UNIQUE, 3, 1'b1);
    way = int'(lock_drive[7].loc.index);
    lose_way(7, 8, set, 110, REQ_READ_SHARED, 4);
    await_reinstall(7);
    expect_result(7, ResDone, 0);
    if (trk_last_index[7] == way) fail("the re-install took its retired way");
    expect_event("demote");
    release_all();
    drain();
    check_rows(1'b1);

    set = 302;
    $display("reinstall: every way locked, the line goes to a victim entry");
    for (int index = 0; index < NUM_WAYS; index++) begin
      op(10 + index, set, 100 + index, REQ_READ_SHARED, index, 1'b1);
    end
    lose_way(12, 30, set, 200, REQ_READ_SHARED, 20);
    await_reinstall(12);
    expect_result(12, ResDone, 1);
    release_all();
    drain();
    check_rows(1'b1);

    set = 303;
    $display("reinstall: victim directory full, a back-invalidation for the re-install");
    fill(0, set, 1000, NUM_WAYS + free_entries());
    if (free_entries() != 0) fail("the victim directory is not full");
    op(31, set, 1000 + NUM_WAYS + free_entries(), REQ_READ_SHARED, 1, 1'b1);
    begin
      int tag;
      tag = -1;
      for (int index = 0; index < NUM_WAYS; index++) begin
        if (model[set].ways[index].valid && !(lock_drive[31].loc.valid &&
            !lock_drive[31].loc.in_vic && int'(lock_drive[31].loc.index) == index)) begin
          tag = int'(model[set].ways[index].tag);
        end
      end
      if (lock_drive[31].loc.in_vic) begin
        // The line came from a victim entry: take a line that sits in a way
        op(31, set, tag, REQ_READ_SHARED, 2, 1'b1);
        for (int index = 0; index < NUM_WAYS; index++) begin
          if (model[set].ways[index].valid && int'(model[set].ways[index].tag) != tag) begin
            tag = int'(model[set].ways[index].tag);
          end
        end
      end
      hold_clears = 1'b1;
      lose_way(31, 32, set, tag, REQ_READ_SHARED, 3);
    end
    while (!trk_reinstall[31]) cycle();
    while (trk_reinstall[31] && trk_state[31] != TrkParkOwner) cycle();
    expect_result(31, ResParkOwner);
    release_all();
    trk_hold_forever[31] = 1'b1;
    await_reinstall(31);
    expect_result(31, ResDone);
    release_all();
    drain();
    check_rows(1'b1);

    set = 304;
    $display("reinstall: victim directory off and every way locked, the re-install parks");
    set_enable(1'b0);
    for (int index = 0; index < NUM_WAYS; index++) begin
      op(33 + index, set, 100 + index, REQ_READ_SHARED, index, 1'b1);
    end
    inject(set, int'(lock_drive[35].loc.index), FaultDouble);
    start(49, set, 300, REQ_READ_SHARED, 30);
    while (!(trk_reinstall[35] && trk_last_result[35] == ResPark)) cycle();
    expect_event("reinstall_DIR_RES_PARK");
    $display("reinstall: a lock drops, the parked re-install comes back");
    release_lock(40);
    repeat (100) cycle();
    release_all();
    trk_hold_forever[35] = 1'b1;
    await_reinstall(35);
    release_all();
    drain();
    set_enable(1'b1);
    check_rows(1'b1);

    set = 305;
    $display("reinstall: a CompAck entry re-installs its line");
    for (int tag = 0; tag < 4; tag++) op(0, set, 100 + tag, REQ_READ_SHARED, tag);
    op(50, set, 102, REQ_READ_SHARED, 9, 1'b1);
    way = int'(lock_drive[50].loc.index);
    hand_to_ack(50, 0);
    inject(set, way, FaultDouble);
    op(51, set, 130, REQ_READ_SHARED, 10);
    while (ack_stage[0] != AckIdle || !lock_drive[NUM_TRK].loc.valid) cycle();
    repeat (4) cycle();
    while (ack_stage[0] != AckIdle) cycle();
    expect_event("lost_ack");
    expect_event("ack_reinstall_DIR_RES_DONE");
    check_tracked(NUM_TRK, ack_line[0], ack_written[0]);
    if (!lock_drive[NUM_TRK].loc.valid || int'(lock_drive[NUM_TRK].loc.index) == way) begin
      fail("the CompAck entry did not move its lock");
    end
    release_ack(0);
    drain();
    check_rows(1'b1);
    expect_event("lost_tracker");
    reinstall_on = 1'b0;
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // Addresses aim at a few hot sets with more lines than the ways and a share
  // of the victim entries, so that demotion, promotion, refill and
  // back-invalidation happen all the time
  task automatic test_random(int operations, int hot_sets, bit toggle, bit finish);
    int set_pool[4];
    int tags_per_set;
    int issued;
    int next_toggle;
    int next_retire_free;
    $display("random: %0d lookups over %0d hot sets%s", operations, hot_sets,
             toggle ? ", victim enable toggled" : "");
    for (int index = 0; index < 4; index++) set_pool[index] = (100 + 37 * index) % NUM_SETS;
    tags_per_set  = NUM_WAYS + 2 * NUM_VIC / hot_sets;
    issued        = 0;
    kill_percent  = 5;
    lock_hold_max = random_lock_hold;
    ack_percent   = 40;
    ack_hold_max  = random_ack_hold;
    clear_delay_min = 4;
    clear_delay_max = 80;
    next_toggle   = cycle_count + 500 + $urandom_range(1500);
    next_retire_free = cycle_count + 300;
    while (issued < operations && !traffic_stop) begin
      int trk;
      cycle();

      if (toggle && cycle_count >= next_toggle) begin
        @(negedge clk);
        csr_dir_victim_enable = !csr_dir_victim_enable;
        toggle_count++;
        if (trace) $display("cycle %0d: victim enable %0d", cycle_count, csr_dir_victim_enable);
        // Enabled spells are the longer ones, so that the entries fill up
        next_toggle = cycle_count + (csr_dir_victim_enable ? 1000 + $urandom_range(3000) :
                                                             200 + $urandom_range(800));
        continue;
      end

      // With re-install on, retired ways return to service now and then, so
      // that later losses are retired and their lines need a new place
      if (reinstall_on && cycle_count >= next_retire_free) begin
        free_retire_table();
        next_retire_free = cycle_count + 200 + $urandom_range(400);
      end

      // Occasional faults in quiet sets. With re-install on, a double error
      // goes into a way that a tracker or CompAck entry holds locked, and no
      // other way that a client holds is touched.
      if (fault_percent > 0 && $urandom_range(399) < fault_percent) begin
        int set;
        int way;
        set = set_pool[$urandom_range(hot_sets - 1)];
        way = $urandom_range(NUM_WAYS - 1);
        if (set_quiet(set) && !(reinstall_on && way_held(set, way))) begin
          inject(set, way, 1 + $urandom_range(fault_kinds - 1));
        end
      end
      if (reinstall_on && $urandom_range(399) < fault_percent) begin
        int first;
        first = $urandom_range(NUM_LOCK - 1);
        for (int step = 0; step < NUM_LOCK; step++) begin
          int client;
          bit hot;
          client = (first + step) % NUM_LOCK;
          hot = 1'b0;
          for (int index = 0; index < hot_sets; index++) begin
            if (int'(lock_drive[client].set) == set_pool[index]) hot = 1'b1;
          end
          if (hot && held_entry(client) && set_quiet(int'(lock_drive[client].set))) begin
            inject(int'(lock_drive[client].set), int'(lock_drive[client].loc.index), FaultDouble);
            count_event("fault_on_held_way");
            break;
          end
        end
      end

      if ($urandom_range(99) < 60) begin
        int      set;
        int      tag;
        int      pick;
        req_op_e opcode;
        int      source;
        line_t   line;
        trk = (idle_count() > 1) ? free_tracker() : -1;
        if (trk < 0) continue;
        pick = $urandom_range(19);
        if (pick < 19) set = set_pool[$urandom_range(hot_sets - 1)];
        else set = $urandom_range(NUM_SETS - 1);
        tag  = 1000 + $urandom_range(tags_per_set - 1);
        line = make_line(set, tag);
        if (line_busy(line)) continue;
        pick   = $urandom_range(99);
        source = $urandom_range(63);
        if (focus_core >= 0 && $urandom_range(1) == 0) begin
          source = focus_core;
        end
        if (pick < 40) opcode = REQ_READ_SHARED;
        else if (pick < 55) opcode = REQ_READ_UNIQUE;
        else if (pick < 59) opcode = REQ_CLEAN_UNIQUE;
        else if (pick < 63) opcode = REQ_MAKE_UNIQUE;
        else if (pick < 72) opcode = REQ_EVICT;
        else if (pick < 82) opcode = REQ_WRITE_BACK_FULL;
        else begin
          source = 64 + $urandom_range(7);
          case ($urandom_range(6))
            0, 1, 6: opcode = REQ_READ_ONCE;
            2: opcode = REQ_WRITE_UNIQUE_FULL;
            3: opcode = REQ_WRITE_UNIQUE_PTL;
            4: opcode = REQ_ATOMIC_LOAD;
            default: opcode = REQ_ATOMIC_SWAP;
          endcase
        end
        // Most evictions come from a holder of a line of the set
        if ((opcode == REQ_EVICT || opcode == REQ_WRITE_BACK_FULL) && $urandom_range(3) != 0) begin
          line_t known;
          int    holder;
          holder = known_holder(set, known);
          if (holder >= 0 && holder != offline_core) begin
            line   = known;
            source = holder;
          end
        end
        // An offline core sends nothing
        if (source == offline_core) source = (source + 1) % 64;
        start_job(trk, line, opcode, source, 1'b0);
        issued++;
      end
    end
    if (!finish) return;
    kill_percent = 0;
    drain();
    release_all();
    drain();
    check_rows(1'b1);
  endtask

  // ==========================================================================
  // Registers and purge starts
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] CtrlOffset = 12'h008;
  localparam logic [APB_ADDR_W-1:0] StatusOffset = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] IrqStatusOffset = 12'h010;
  localparam logic [APB_ADDR_W-1:0] PurgeTargetOffset = 12'h020;
  localparam logic [APB_ADDR_W-1:0] RetireFreeOffset = 12'h054;

  int apb_cycle;

  // PREADY is waited for, because it is low in the first cycle after reset
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] offset, logic [31:0] data,
                            output logic [31:0] read_data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = offset;
    apb_pwdata  = data;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    read_data = apb_prdata;
    apb_cycle = cycle_count;
    if (apb_pslverr !== 1'b0) fail("PSLVERR set");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] offset, logic [31:0] data);
    logic [31:0] ignored;
    apb_access(1'b1, offset, data, ignored);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] offset, output logic [31:0] data);
    apb_access(1'b0, offset, '0, data);
  endtask

  // STATUS against the walker model. A read within a cycle of the last purge
  // answer may see either side of it.
  task automatic check_status();
    logic [31:0] value;
    apb_read(StatusOffset, value);
    check_count++;
    if (apb_cycle - purge_finish_cycle >= -1 && apb_cycle - purge_finish_cycle <= 1) return;
    if (value[STATUS_PURGE_BUSY_LSB] != purge_running ||
        value[STATUS_PURGE_DONE_LSB] != (purge_finished && !purge_running)) begin
      fail($sformatf("STATUS %h, expected busy %0d done %0d", value, purge_running,
                     purge_finished && !purge_running));
    end
  endtask

  // A start while a purge runs is refused and leaves the running one as it is
  task automatic start_purge(int core);
    logic [31:0] value;
    bit          accept;
    apb_write(PurgeTargetOffset, 32'(core));
    accept = !purge_running;
    apb_write(CtrlOffset, 32'h3);
    if (accept) begin
      purge_running    = 1'b1;
      purge_finished   = 1'b0;
      purge_core       = core;
      purge_next_set   = 0;
      purge_done_count = 0;
      purge_count      = 0;
      purge_most_waited = 0;
      count_event("purge_started");
    end
    apb_read(IrqStatusOffset, value);
    check_count++;
    if (value[IRQ_PURGE_REFUSED_LSB] == accept) begin
      fail($sformatf("purge start %s, expected %s", accept ? "refused" : "taken",
                     accept ? "taken" : "refused"));
    end
    if (!accept) begin
      apb_write(IrqStatusOffset, 32'(1) << IRQ_PURGE_REFUSED_LSB);
      count_event("purge_refused_busy");
    end
  endtask

  // Empties the retire table while the port is idle and every report is
  // out, so that no operation can see the table from before the write
  task automatic free_retire_table();
    hold_port = 1'b1;
    while (inflight.size() > 0 || expect_lost_set.size() > 0 || expect_ecc_set.size() > 0) begin
      cycle();
    end
    repeat (4) cycle();
    apb_write(RetireFreeOffset, 32'hFF);
    repeat (4) cycle();
    check_count++;
    if (dir_csr_retire_valid != '0) fail("retire table not empty after RETIRE_FREE");
    retired_set.delete();
    retired_way.delete();
    hold_port = 1'b0;
    count_event("retire_table_freed");
  endtask

  task automatic wait_purge();
    int start;
    start = cycle_count;
    while (purge_running) begin
      repeat (50) cycle();
      check_status();
      if (cycle_count - start > 20 * NUM_SETS * PurgeShare) $fatal(1, "purge did not finish");
    end
    repeat (2) cycle();
    check_status();
    if (purge_count != NUM_SETS) fail($sformatf("purge made %0d operations", purge_count));
    $display("purge of core %0d: %0d sets in %0d cycles, at most %0d grants waited", purge_core,
             purge_count, cycle_count - start, purge_most_waited);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic reset_state();
    kill_percent       = 0;
    lock_hold_max      = 0;
    ack_percent        = 0;
    ack_hold_max       = 0;
    clear_delay_min    = 4;
    clear_delay_max    = 20;
    hold_clears        = 1'b0;
    present_pointer    = 0;
    presented_trk      = -1;
    presented_slot     = -1;
    first_accept_cycle = -1;
    kill_next          = 1'b0;
    accepted_now       = 1'b0;
    last_answer_cycle  = -10;
    wake_count         = 0;
    stage_d0           = -1;
    stage_d1           = -1;
    stage_d2           = -1;
    stage_d3           = -1;
    stage_cancel       = -1;
    stage_second       = 1'b0;
    last_written       = -1;
    last_decision_cycle = -10;
    behind_lines.delete();
    behind_lines_prev.delete();
    retired_set.delete();
    retired_way.delete();
    expect_ecc_set.delete();
    expect_ecc_way.delete();
    expect_lost_set.delete();
    expect_lost_way.delete();
    expect_lost_due.delete();
    last_lost_cycle     = -10;
    lost_valid_q        = 1'b0;
    lost_q              = '0;
    offline_core        = -1;
    focus_core          = -1;
    traffic_stop        = 1'b0;
    hold_port           = 1'b0;
    purge_running       = 1'b0;
    purge_finished      = 1'b0;
    purge_core          = 0;
    purge_next_set      = 0;
    purge_done_count    = 0;
    purge_finish_cycle  = -10;
    purge_waited_grants = 0;
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    apb_pwrite          = 1'b0;
    apb_paddr           = '0;
    apb_pwdata          = '0;
    apb_pstrb           = '0;
    inflight.delete();
    claims.delete();
    row_check_set.delete();
    row_check_due.delete();
    for (int set = 0; set < NUM_SETS; set++) begin
      model[set].plru      = '0;
      set_inflight[set]    = 0;
      set_quiet_after[set] = 0;
      set_touched[set]     = 1'b0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        model[set].ways[way].valid   = 1'b0;
        model[set].ways[way].tag     = '0;
        model[set].ways[way].holders = holders_none();
        fault_kind[set][way]         = 0;
      end
    end
    victim.plru = '0;
    for (int entry = 0; entry < NUM_VIC; entry++) begin
      victim.entries[entry].vstate  = VicFree;
      victim.entries[entry].line    = '0;
      victim.entries[entry].holders = holders_none();
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slots[slot]         = '{default: 0};
      binv_dir_busy[slot] = 1'b0;
      binv_dir_pin[slot]  = '0;
    end
    for (int index = 0; index < NUM_TRK; index++) begin
      trk_state[index]        = TrkIdle;
      trk_hold_forever[index] = 1'b0;
      trk_timer[index]        = 0;
      trk_responses[index]    = 0;
      trk_replay[index]       = 1'b0;
      trk_last_result[index]  = ResNone;
      trk_reinstall[index]    = 1'b0;
      trk_written[index]      = holders_none();
    end
    for (int index = 0; index < NUM_LOCK; index++) begin
      lock_drive[index]   = '0;
      trk_dir_lock[index] = '0;
    end
    for (int index = 0; index < NUM_ACK; index++) begin
      ack_hold_forever[index] = 1'b0;
      ack_timer[index]        = 0;
      ack_stage[index]        = AckIdle;
      ack_written[index]      = holders_none();
    end
  endtask

  // The scrub owns the port after reset and writes every row once. A request
  // may be offered from the first cycle after reset and must wait for it, and
  // a purge started then must be refused.
  task automatic reset_and_scrub(int reset_cycles, bit offer_request, bit start_purge = 1'b0);
    int scrub_cycles;
    @(negedge clk);
    engine_on         = 1'b0;
    rst_n             = 1'b0;
    trk_dir_req_valid = 1'b0;
    trk_dir_req       = '0;
    trk_dir_kill      = 1'b0;
    reset_state();
    repeat (reset_cycles) @(negedge clk);
    rst_n              = 1'b1;
    scrub_cycles       = 0;
    if (start_purge) begin
      fork
        apb_write(CtrlOffset, 32'h3);
      join_none
    end
    trk_dir_req_valid  = offer_request;
    trk_dir_req.op     = DIR_OP_LOOKUP;
    trk_dir_req.opcode = REQ_READ_SHARED;
    trk_dir_req.line   = make_line(3, 77);
    while (!dir_csr_scrub_done) begin
      @(posedge clk);
      if (dir_trk_req_ready) fail("ready before the scrub finished");
      if (dir_trk_rsp_valid || dir_csr_ecc_valid || dir_binv_start_valid) begin
        fail("output valid during the scrub");
      end
      scrub_cycles++;
      if (scrub_cycles > 2 * NUM_SETS) $fatal(1, "scrub did not finish");
      @(negedge clk);
    end
    trk_dir_req_valid = 1'b0;
    trk_dir_req       = '0;
    if (scrub_cycles != DIR_BANK_ROWS) fail($sformatf("scrub took %0d cycles", scrub_cycles));
    if (start_purge) begin
      logic [31:0] value;
      apb_read(IrqStatusOffset, value);
      check_count++;
      if (!value[IRQ_PURGE_REFUSED_LSB]) fail("a purge start during the scrub was not refused");
      apb_read(StatusOffset, value);
      if (value[STATUS_PURGE_BUSY_LSB] || value[STATUS_PURGE_DONE_LSB] ||
          !value[STATUS_SCRUB_DONE_LSB]) begin
        fail($sformatf("STATUS %h after a refused start", value));
      end
      apb_write(IrqStatusOffset, 32'(1) << IRQ_PURGE_REFUSED_LSB);
      count_event("purge_refused_in_scrub");
    end
    check_rows(1'b0);
    last_progress = cycle_count;
    engine_on     = 1'b1;
  endtask

`include "tb_mhn_dir_bank.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  // Directed tests that use more trackers than the layout build has
  task automatic needs_full_build(string name);
    if (NUM_TRK < 32) $fatal(1, "test %s needs the full build", name);
  endtask

  initial begin
    string test_name;
    int    operations;
    int    hot_sets;

    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("operations=%d", operations)) operations = 3000;
    if (!$value$plusargs("hot_sets=%d", hot_sets)) hot_sets = 1 + $urandom_range(3);
    trace = $test$plusargs("trace");
    if (!$value$plusargs("fault_percent=%d", fault_percent)) fault_percent = 1;
    if (!$value$plusargs("lock_hold=%d", random_lock_hold)) random_lock_hold = 200;
    if (!$value$plusargs("ack_hold=%d", random_ack_hold)) random_ack_hold = 60;
    if (!$value$plusargs("fault_kinds=%d", fault_kinds)) fault_kinds = 3;
    reinstall_on = $test$plusargs("reinstall");

    rst_n                 = 1'b0;
    trk_dir_req_valid     = 1'b0;
    trk_dir_req           = '0;
    trk_dir_kill          = 1'b0;
    csr_dir_victim_enable = 1'b1;
    build_code();
    engine_on     = 1'b0;
    error_count   = 0;
    check_count   = 0;
    cycle_count   = 0;
    last_progress = 0;
    toggle_count  = 0;
    reset_and_scrub(3, 1'b0);

    case (test_name)
      "directed": begin
        test_flows();
        test_back_to_back();
        test_stream();
      end
      "ecc": begin
        needs_full_build(test_name);
        test_ecc();
      end
      "random": test_random(operations, hot_sets, 1'b0, 1'b1);
      "reset": begin
        test_random(operations / 4, hot_sets, 1'b1, 1'b0);
        $display("reset: in the middle of traffic");
        reset_and_scrub(2, 1'b1);
        test_flows();
        test_random(operations / 2, hot_sets, 1'b1, 1'b1);
      end
      "vic_replace": begin
        needs_full_build(test_name);
        test_replace();
      end
      "vic_binv": begin
        needs_full_build(test_name);
        test_binv();
      end
      "vic_locks": test_locks();
      "vic_disabled": test_disabled();
      "vic_full": test_full_pnr();
      "vic_wake": test_wake_pnr();
      "vic_stall": test_stall();
      "vic_binv_corrected": test_binv_corrected();
      "vic_claim_corrected": test_claim_corrected();
      "vic_claim_pair": test_claim_pair();
      "vic_random": test_random(operations, hot_sets, 1'b1, 1'b1);
      "purge": test_purge();
      "purge_random": test_purge_random(operations, hot_sets);
      "reinstall": begin
        needs_full_build(test_name);
        test_reinstall();
      end
      "reinstall_random": begin
        test_random(operations, hot_sets, 1'b1, 1'b1);
        expect_event("lost_tracker");
        expect_event("reinstall_DIR_RES_DONE");
      end
      "bank_stream": test_bank_stream();
      "bank_write_next": test_bank_write_next();
      "bank_b1_entry": test_bank_b1_entry();
      "bank_b1_corrected": test_bank_b1_corrected();
      "bank_b1_slot": test_bank_b1_slot();
      "bank_b1_target": test_bank_b1_target();
      "bank_b2_corrected": test_bank_b2(FaultSingle);
      "bank_b2_uncorrectable": test_bank_b2(FaultDouble);
      "bank_purge": test_bank_purge();
      "bank_reset": test_bank_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    release_all();
    drain();
    check_rows(1'b1);

    repeat (4) cycle();
    if (expect_ecc_set.size() != 0) begin
      fail($sformatf("%0d reports never came", expect_ecc_set.size()));
    end

    $display("checks %0d, responses %0d, kills %0d, reports %0d, enable toggles %0d", check_count,
             response_count, kill_count, ecc_count, toggle_count);
    $display("lost entries %0d, purge operations %0d", lost_count, purge_count);
    foreach (events[name]) $display("  %s %0d", name, events[name]);
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", error_count);
    end
    $finish;
  end

endmodule
