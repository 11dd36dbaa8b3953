// ============================================================================
// mhn_coh_chk.sv : Replay discipline and lost-entry log of the directory port
// ============================================================================

module mhn_coh_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         trk_dir_req_valid,
    input trk_dir_req_t trk_dir_req,
    input logic         dir_trk_req_ready,
    input logic         dir_trk_rsp_valid,
    input dir_trk_rsp_t dir_trk_rsp,
    input trk_lock_t    trk_dir_lock      [NUM_LOCK],
    input logic            dir_binv_start_valid,
    input dir_binv_start_t dir_binv_start,
    input logic         dir_trk_lost_valid,
    input dir_ecc_log_t dir_trk_lost
);

  localparam int ClientW = $clog2(NUM_LOCK);
  localparam int ReadDepth = 4;
  localparam int LockDepth = 6;

  typedef enum logic [1:0] {
    HOLD_NONE,
    HOLD_PARK,
    HOLD_WAIT
  } hold_e;

  // One lost-entry pulse, with the lock owners seen at the row read (four
  // cycles earlier), at the pulse, and in any cycle from the acceptance of
  // the operation (six cycles earlier) to the pulse. The testbench reads
  // this log.
  typedef struct {
    int unsigned cycle;
    int          set;
    int          way;
    int          held_at_read;
    int          held_at_pulse;
    int          held_since_accept;
  } lost_report_t;

  lost_report_t lost_log            [$];
  int unsigned  cycle_count;
  int unsigned  park_ack_reinstall;
  int unsigned  park_trk_reinstall;
  int unsigned  wait_reinstall;

  // ==========================================================================
  // Client of each port event
  // ==========================================================================

  function automatic int client_of(logic client_ack, trk_idx_t trk);
    return client_ack ? NUM_TRK + int'(trk[ACK_W-1:0]) : int'(trk);
  endfunction

  logic   req_accept;
  int     req_client;
  logic   rsp_client_valid;
  int     rsp_client;
  logic   rsp_holds;
  hold_e  rsp_hold_kind;

  assign req_accept = trk_dir_req_valid && dir_trk_req_ready && trk_dir_req.op != DIR_OP_CLEAR &&
      trk_dir_req.op != DIR_OP_PURGE;
  assign req_client = client_of(trk_dir_req.client_ack, trk_dir_req.trk);
  assign rsp_client_valid = dir_trk_rsp_valid && dir_trk_rsp.result != DIR_RES_CLEARED;
  assign rsp_client = client_of(dir_trk_rsp.client_ack, dir_trk_rsp.trk);
  assign rsp_holds = rsp_client_valid &&
      ((dir_trk_rsp.result == DIR_RES_PARK && !dir_trk_rsp.binv_owner) ||
       dir_trk_rsp.result == DIR_RES_WAIT);
  assign rsp_hold_kind = dir_trk_rsp.result == DIR_RES_WAIT ? HOLD_WAIT : HOLD_PARK;

  // ==========================================================================
  // Wake events
  // ==========================================================================

  // Any change of a valid lock counts, a superset of the drops and moves that
  // the trackers take as wake events, so the check never fires on a replay
  // that a real wake event allowed
  trk_lock_t lock_history[1:LockDepth][NUM_LOCK];
  logic      lock_changed;
  logic      cleared_now;
  binv_idx_t cleared_slot;
  logic      done_frees;
  logic      park_wake;

  always_comb begin
    lock_changed = 1'b0;
    for (int index = 0; index < NUM_LOCK; index++) begin
      if (lock_history[1][index].loc.valid && trk_dir_lock[index] != lock_history[1][index]) begin
        lock_changed = 1'b1;
      end
    end
  end

  assign cleared_now = dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_CLEARED;
  assign cleared_slot = dir_trk_rsp.slot;
  assign done_frees = dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_DONE &&
      ((dir_trk_rsp.hit && !dir_trk_rsp.loc.valid) || dir_trk_rsp.vic_hit);
  assign park_wake = cleared_now || lock_changed || done_frees;

  // ==========================================================================
  // Held clients
  // ==========================================================================

  hold_e     hold_q         [NUM_LOCK];
  binv_idx_t hold_slot_q    [NUM_LOCK];
  logic      woken_since_q  [NUM_LOCK];
  logic      hold_is_reinstall_q[NUM_LOCK];
  logic      pending_reinstall_q[NUM_LOCK];

  function automatic logic wakes(hold_e kind, binv_idx_t slot);
    if (kind == HOLD_PARK) return park_wake;
    if (kind == HOLD_WAIT) return cleared_now && cleared_slot == slot;
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < NUM_LOCK; client++) begin
        hold_q[client]              <= HOLD_NONE;
        hold_slot_q[client]         <= '0;
        woken_since_q[client]       <= 1'b0;
        hold_is_reinstall_q[client] <= 1'b0;
        pending_reinstall_q[client] <= 1'b0;
      end
    end else begin
      for (int client = 0; client < NUM_LOCK; client++) begin
        // Wake events seen after the operation was accepted
        if (park_wake) woken_since_q[client] <= 1'b1;
        if (hold_q[client] != HOLD_NONE && wakes(hold_q[client], hold_slot_q[client])) begin
          hold_q[client] <= HOLD_NONE;
        end
      end

      if (req_accept) begin
        woken_since_q[req_client]       <= park_wake;
        pending_reinstall_q[req_client] <= trk_dir_req.op == DIR_OP_REINSTALL;
        hold_q[req_client]              <= HOLD_NONE;
      end

      // A PARK or WAIT after a wake event noted since the acceptance may be
      // replayed at once
      if (rsp_client_valid) begin
        hold_q[rsp_client] <= HOLD_NONE;
        if (rsp_holds && !(rsp_hold_kind == HOLD_PARK && (woken_since_q[rsp_client] || park_wake))
            && !(rsp_hold_kind == HOLD_WAIT && woken_since_q[rsp_client])) begin
          hold_q[rsp_client]              <= rsp_hold_kind;
          hold_slot_q[rsp_client]         <= dir_trk_rsp.slot;
          hold_is_reinstall_q[rsp_client] <= pending_reinstall_q[rsp_client];
        end
      end
    end
  end

  logic held_now;
  assign held_now = hold_q[req_client] != HOLD_NONE &&
      !wakes(hold_q[req_client], hold_slot_q[req_client]);

  a_no_replay_without_wake :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> !held_now)
  else
    $error(
        "%s %0d sent a %s again after %s with no wake event between",
        req_client >= NUM_TRK ? "CompAck entry" : "tracker",
        req_client >= NUM_TRK ? req_client - NUM_TRK : req_client,
        trk_dir_req.op == DIR_OP_REINSTALL ? "re-install" : "lookup",
        hold_q[req_client] == HOLD_WAIT ? "WAIT" : "PARK"
    );

  // Answers to re-installs that leave the client waiting
  always_ff @(posedge clk) begin
    if (rst_n && rsp_holds && pending_reinstall_q[rsp_client]) begin
      if (rsp_hold_kind == HOLD_WAIT) wait_reinstall <= wait_reinstall + 1;
      else if (rsp_client >= NUM_TRK) park_ack_reinstall <= park_ack_reinstall + 1;
      else park_trk_reinstall <= park_trk_reinstall + 1;
    end
  end

  c_ack_reinstall_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_holds && rsp_client >= NUM_TRK && pending_reinstall_q[rsp_client]);

  // ==========================================================================
  // Owner of a back-invalidation
  // ==========================================================================

  // The clear of a slot names the owner that its start named, a CompAck
  // entry included, and the CLEARED response goes back to that owner
  logic     slot_owner_valid_q[NUM_BINV];
  logic     slot_owner_ack_q  [NUM_BINV];
  trk_idx_t slot_owner_q      [NUM_BINV];
  logic     clear_accept;
  binv_idx_t clear_slot;

  assign clear_accept = trk_dir_req_valid && dir_trk_req_ready && trk_dir_req.op == DIR_OP_CLEAR;
  assign clear_slot = trk_dir_req.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        slot_owner_valid_q[slot] <= 1'b0;
        slot_owner_ack_q[slot]   <= 1'b0;
        slot_owner_q[slot]       <= '0;
      end
    end else if (dir_binv_start_valid) begin
      slot_owner_valid_q[dir_binv_start.slot] <= dir_binv_start.owner_valid;
      slot_owner_ack_q[dir_binv_start.slot]   <= dir_binv_start.owner_ack;
      slot_owner_q[dir_binv_start.slot]       <= dir_binv_start.owner;
    end
  end

  a_clear_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_accept && slot_owner_valid_q[clear_slot] |->
    trk_dir_req.owner_valid && trk_dir_req.client_ack == slot_owner_ack_q[clear_slot] &&
    trk_dir_req.trk == slot_owner_q[clear_slot])
  else
    $error(
        "clear of slot %0d names %s %0d (owner_valid %0b), its start named %s %0d",
        clear_slot,
        trk_dir_req.client_ack ? "CompAck entry" : "tracker",
        trk_dir_req.trk,
        trk_dir_req.owner_valid,
        slot_owner_ack_q[clear_slot] ? "CompAck entry" : "tracker",
        slot_owner_q[clear_slot]
    );

  c_ack_owns_binv :
  cover property (@(posedge clk) disable iff (!rst_n)
    dir_binv_start_valid && dir_binv_start.owner_valid && dir_binv_start.owner_ack);

  // ==========================================================================
  // Lost-entry log
  // ==========================================================================

  function automatic int lock_owner(int depth, set_idx_t set, logic [WAY_W-1:0] way);
    trk_lock_t lock;
    for (int index = 0; index < NUM_LOCK; index++) begin
      lock = depth == 0 ? trk_dir_lock[index] : lock_history[depth][index];
      if (lock.loc.valid && !lock.loc.in_vic && lock.set == set &&
          lock.loc.index[WAY_W-1:0] == way) begin
        return index;
      end
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    lock_history[1] <= trk_dir_lock;
    for (int depth = 2; depth <= LockDepth; depth++) lock_history[depth] <= lock_history[depth-1];
    cycle_count <= cycle_count + 1;
    if (rst_n && dir_trk_lost_valid) begin
      lost_report_t report;
      report.cycle         = cycle_count;
      report.set           = int'(dir_trk_lost.set);
      report.way           = int'(dir_trk_lost.way);
      report.held_at_read  = lock_owner(ReadDepth, dir_trk_lost.set, dir_trk_lost.way);
      report.held_at_pulse = lock_owner(0, dir_trk_lost.set, dir_trk_lost.way);
      report.held_since_accept = -1;
      for (int depth = LockDepth; depth >= 0; depth--) begin
        if (report.held_since_accept < 0) begin
          report.held_since_accept = lock_owner(depth, dir_trk_lost.set, dir_trk_lost.way);
        end
      end
      lost_log.push_back(report);
    end
  end

endmodule

bind mhn_dir mhn_coh_chk u_mhn_coh_chk (.*);
