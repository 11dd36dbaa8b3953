// ============================================================================
// mhn_trk_chk.sv : Assertions bound to mhn_trk
// ============================================================================

module mhn_trk_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input req_trk_alloc_t                  req_trk_alloc,
    input logic            [  NUM_TRK-1:0] trk_req_free,
    input logic                            req_trk_rsp_valid,
    input logic                            trk_req_rsp_ready,
    input logic                            rsp_out_valid,
    input logic                            rsp_out_ready,
    input rsp_flit_t                       rsp_out_flit,
    input logic                            rsp_in_ready,
    input logic                            trk_dir_req_valid,
    input trk_dir_req_t                    trk_dir_req,
    input logic                            dir_trk_req_ready,
    input logic                            trk_dir_kill,
    input logic                            dir_trk_rsp_valid,
    input dir_trk_rsp_t                    dir_trk_rsp,
    input trk_lock_t                       trk_dir_lock          [NUM_LOCK],
    input logic            [  NUM_TRK-1:0] handover_here,
    input logic                            handover_valid,
    input trk_idx_t                        handover_trk,
    input ack_idx_t                        handover_entry,
    input logic            [  NUM_TRK-1:0] entry_handover_ready,
    input logic            [  NUM_TRK-1:0] entry_stream_ready,
    input logic                            dir_binv_start_valid,
    input dir_binv_start_t                 dir_binv_start,
    input logic            [ NUM_BINV-1:0] binv_dir_busy,
    input trk_snp_job_t                    trk_snp_job,
    input logic                            snp_trk_job_ready,
    input logic                            dat_trk_evt_valid,
    input dat_trk_evt_t                    dat_trk_evt,
    input trk_axi_aw_t                     trk_axi_aw,
    input logic                            axi_trk_aw_ready,
    input line_t                           haz_trk_line          [ NUM_TRK],
    input logic                            trk_snp_job_valid,
    input logic            [  SNP_JOB_W:0] snp_trk_free_jobs,
    input logic                            snp_trk_done_valid,
    input snp_trk_done_t                   snp_trk_done,
    input logic                            trk_dat_alloc_valid,
    input logic                            trk_dat_send_valid,
    input logic                            trk_dat_free_valid,
    input logic                            trk_axi_ar_valid,
    input logic                            trk_axi_aw_valid,
    input logic                            trk_csr_unexp_valid,
    input logic            [      TRK_W:0] trk_csr_active,
    input trk_phase_e                      entry_phase           [ NUM_TRK],
    input logic            [  NUM_TRK-1:0] entry_release,
    input logic                            job_push_valid,
    input logic                            job_push_ready,
    input logic            [  SNP_JOB_W:0] jobs_held,
    input logic            [     BINV_W:0] binv_jobs_held,
    input logic            [SNP_JOB_W+1:0] lookups_out,
    input logic            [  NUM_TRK-1:0] entry_amo_partial,
    input logic            [  NUM_TRK-1:0] entry_amo_want,
    input logic                            trk_dat_amo_valid,
    input trk_dat_amo_t                    trk_dat_amo,
    input logic                            dat_trk_amo_done_valid,
    input trk_idx_t                        dat_trk_amo_done_trk,
    input req_op_e                         entry_opcode          [ NUM_TRK],
    input trk_reinstall_e                  entry_reinstall       [ NUM_TRK],
    input logic            [  NUM_TRK-1:0] stream_claim_here,
    input logic            [  NUM_TRK-1:0] entry_reinstall_owed,
    input logic                            wake_q,
    input logic            [ NUM_BINV-1:0] cleared_q,
    input logic            [  NUM_TRK-1:0] entry_lookup_prio,
    input logic            [  NUM_TRK-1:0] lookup_accepted,
    input logic                            trk_snp_offer_valid,
    input trk_snp_offer_t                  trk_snp_offer,
    input logic                            snp_trk_offer_ready,
    input logic                            snp_trk_answer_valid,
    input snp_trk_answer_t                 snp_trk_answer,
    input logic            [  NUM_TRK-1:0] rsp_sent,
    input rsp_op_e                         entry_rsp_opcode      [ NUM_TRK],
    input core_id_t                        entry_stash_tgt       [ NUM_TRK]
);

  localparam int WaitLimit = 20000;

  logic [NUM_TRK-1:0] in_flow;
  logic [NUM_TRK-1:0] locked;
  logic [NUM_TRK-1:0] may_lock;
  logic [NUM_TRK-1:0] waiting;
  logic [NUM_TRK-1:0] start_line_locked;
  logic [NUM_TRK-1:0] evict_out;

  always_comb begin
    for (int index = 0; index < NUM_TRK; index++) begin
      in_flow[index] = (entry_phase[index] == PH_FLOW);
      locked[index] = trk_dir_lock[index].loc.valid;
      may_lock[index] = !(entry_phase[index] inside {PH_IDLE, PH_CHAINED, PH_LOOKUP_NEW,
                                                     PH_LOOKUP_WOKEN, PH_STASH});
      waiting[index] = entry_phase[index] inside {PH_PARK_OWNER, PH_PARK_RETRY, PH_WAIT_SLOT};
      start_line_locked[index] = locked[index] && (haz_trk_line[index] == dir_binv_start.line);
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rsp_out_valid && !rsp_in_ready &&
      !trk_snp_job_valid && !trk_dat_alloc_valid && !trk_dat_send_valid && !trk_dat_free_valid &&
      !trk_axi_aw_valid && !trk_csr_unexp_valid);
  a_rsp_in_ready_low_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !rsp_in_ready);
  a_rsp_in_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) |-> rsp_in_ready);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_rsp_out_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rsp_out_valid && !rsp_out_ready |=> rsp_out_valid && $stable(
      rsp_out_flit
  ));
  a_intake_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_req_rsp_ready |-> req_trk_rsp_valid);
  a_kill_after_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_dir_kill |-> $past(
      trk_dir_req_valid && dir_trk_req_ready
  ));

  // ==========================================================================
  // Trackers
  // ==========================================================================

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_trk_alloc.valid |-> trk_req_free[req_trk_alloc.trk]);
  a_dir_rsp_in_dir :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && !dir_trk_rsp.client_ack && (dir_trk_rsp.result != DIR_RES_CLEARED) |->
      (entry_phase[dir_trk_rsp.trk] == PH_DIR) || (entry_reinstall[dir_trk_rsp.trk] == RI_DIR) ||
      evict_out[dir_trk_rsp.trk]);
  // A REPLAY answer is never dropped: the tracker goes back to the port
  trk_idx_t replay_trk_q;

  always_ff @(posedge clk) begin
    replay_trk_q <= dir_trk_rsp.trk;
  end

  a_replay_resent :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && !dir_trk_rsp.client_ack && (dir_trk_rsp.result == DIR_RES_REPLAY) |=>
      (entry_phase[replay_trk_q] == PH_LOOKUP_REPLAY) || (entry_reinstall[replay_trk_q] == RI_WANT) ||
      entry_lookup_prio[replay_trk_q]);

  a_cleared_to_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && !dir_trk_rsp.client_ack && (dir_trk_rsp.result == DIR_RES_CLEARED) &&
      dir_trk_rsp.owner_valid |->
      (entry_phase[dir_trk_rsp.trk] == PH_PARK_OWNER) ||
      (entry_reinstall[dir_trk_rsp.trk] == RI_OWNER));

  // A tracker keeps only its opcode and a flow variant, so the flow of every
  // lookup DONE must come back whole from the two
  a_flow_variant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && !dir_trk_rsp.client_ack && (dir_trk_rsp.result == DIR_RES_DONE) &&
      (entry_phase[dir_trk_rsp.trk] == PH_DIR) |->
      trk_flow_unpack(
      entry_opcode[dir_trk_rsp.trk], trk_flow_pack(trk_flow_keep(dir_trk_rsp.flow))
  ) == trk_flow_keep(
      dir_trk_rsp.flow
  ));

  // A tracker re-installs only the entry it holds, during its flow, and the
  // directory answers a re-install with no snoop or memory read
  a_reinstall_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && (trk_dir_req.op == DIR_OP_REINSTALL) && !trk_dir_req.client_ack |->
      in_flow[trk_dir_req.trk] && locked[trk_dir_req.trk] &&
      (entry_reinstall[trk_dir_req.trk] == RI_WANT));
  a_reinstall_done_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
      (dir_trk_rsp.client_ack || (entry_reinstall[dir_trk_rsp.trk] == RI_DIR)) |->
      (dir_trk_rsp.flow.snp_tgt == TGT_NONE) && (dir_trk_rsp.flow.mem_read == MRD_NONE));
  a_snp_done_in_flow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) snp_trk_done_valid && !agent_is_binv(
      snp_trk_done.agent
  ) |-> in_flow[agent_trk(
      snp_trk_done.agent
  )]);

  // A main-array lock that is hidden at the end of a flow keeps the tracker
  // for the watch, unless a lost pulse takes it back to a re-install. A lock
  // that a directory answer moved or dropped is not hidden.
  logic [NUM_TRK-1:0] main_locked_q;
  logic [NUM_TRK-1:0] answered_q;
  logic [NUM_TRK-1:0] released_q;
  logic [NUM_TRK-1:0] hidden_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_locked_q <= '0;
      answered_q    <= '0;
      released_q    <= '0;
    end else begin
      for (int index = 0; index < NUM_TRK; index++) begin
        main_locked_q[index] <= locked[index] && !trk_dir_lock[index].loc.in_vic;
        answered_q[index] <= dir_trk_rsp_valid && !dir_trk_rsp.client_ack &&
          (dir_trk_rsp.trk == trk_idx_t'(index));
      end
      released_q <= entry_release;
    end
  end

  assign hidden_now = main_locked_q & ~locked & in_flow & ~released_q & ~answered_q;

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_watch
    a_watch_length :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        hidden_now[index] |-> !entry_release[index] [* (LOST_WATCH - 1)]);
  end

  // No client spins on the directory port: after PARK without a slot of its
  // own or WAIT, a tracker or CompAck entry sends its operation again only
  // after a wake event or a CLEARED response since the operation was sent.
  // A clear names the slot's owner but is the slot's own operation.
  logic [NUM_LOCK-1:0] client_sent;
  logic [NUM_LOCK-1:0] client_answer;
  logic [NUM_LOCK-1:0] client_event;
  logic [NUM_LOCK-1:0] client_parked;
  logic                any_wake;
  int                  request_client;
  int                  answer_client;
  logic                answer_parks;

  assign any_wake = wake_q || (cleared_q != '0);
  assign request_client = trk_dir_req.client_ack ? (NUM_TRK + int'(trk_dir_req.trk[ACK_W-1:0])) :
      int'(trk_dir_req.trk);
  assign answer_client = dir_trk_rsp.client_ack ? (NUM_TRK + int'(dir_trk_rsp.trk[ACK_W-1:0])) :
      int'(dir_trk_rsp.trk);
  assign answer_parks = dir_trk_rsp_valid && (((dir_trk_rsp.result == DIR_RES_PARK) &&
      !dir_trk_rsp.binv_owner) || (dir_trk_rsp.result == DIR_RES_WAIT));

  always_comb begin
    client_sent = '0;
    client_answer = '0;
    client_sent[request_client] = trk_dir_req_valid && dir_trk_req_ready &&
        (trk_dir_req.op != DIR_OP_CLEAR);
    client_answer[answer_client] = answer_parks;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_event  <= '0;
      client_parked <= '0;
    end else begin
      for (int client = 0; client < NUM_LOCK; client++) begin
        if (client_sent[client]) begin
          client_event[client]  <= 1'b0;
          client_parked[client] <= 1'b0;
        end else begin
          if (any_wake) client_event[client] <= 1'b1;
          if (client_answer[client]) client_parked[client] <= 1'b1;
        end
      end
    end
  end

  a_no_port_spin :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && dir_trk_req_ready && (trk_dir_req.op != DIR_OP_CLEAR) |->
      !client_parked[request_client] || client_event[request_client] || any_wake);

  logic [NUM_TRK-1:0] stash_phase;

  always_comb begin
    for (int index = 0; index < NUM_TRK; index++) begin
      stash_phase[index] = (entry_phase[index] == PH_STASH);
    end
  end

  a_release_in_flow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (entry_release & ~in_flow & ~stash_phase) == '0);
  a_lock_after_lookup :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (locked & ~may_lock) == '0);

  // ==========================================================================
  // Parked and waiting trackers
  // ==========================================================================

  // A tracker that waits for a CLEARED or a wake event is never left there
  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_wait
    int wait_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycles <= 0;
      end else begin
        wait_cycles <= waiting[index] ? wait_cycles + 1 : 0;
      end
    end

    a_wait_bounded :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wait_cycles < WaitLimit);
  end

  // ==========================================================================
  // Back-invalidation slots
  // ==========================================================================

  // Progress of each slot, followed from the unit's ports
  logic      [NUM_BINV-1:0] slot_started;
  logic      [NUM_BINV-1:0] slot_no_snoop;
  logic      [NUM_BINV-1:0] slot_snooped;
  logic      [NUM_BINV-1:0] slot_dirty;
  logic      [NUM_BINV-1:0] slot_written;
  logic      [NUM_BINV-1:0] slot_clear_sent;
  logic                     clear_now;
  binv_idx_t                clear_slot;

  assign clear_now  = trk_dir_req_valid && (trk_dir_req.op == DIR_OP_CLEAR);
  assign clear_slot = trk_dir_req.slot;

  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_slot
    logic start_here;

    assign start_here = dir_binv_start_valid && (dir_binv_start.slot == binv_idx_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_started[slot]    <= 1'b0;
        slot_no_snoop[slot]   <= 1'b0;
        slot_snooped[slot]    <= 1'b0;
        slot_dirty[slot]      <= 1'b0;
        slot_written[slot]    <= 1'b0;
        slot_clear_sent[slot] <= 1'b0;
      end else if (start_here) begin
        slot_started[slot]    <= 1'b1;
        slot_no_snoop[slot]   <= (dir_binv_start.state.fmt == FMT_INV);
        slot_snooped[slot]    <= 1'b0;
        slot_dirty[slot]      <= 1'b0;
        slot_written[slot]    <= 1'b0;
        slot_clear_sent[slot] <= 1'b0;
      end else begin
        if (snp_trk_done_valid && snp_trk_done.agent == agent_of_binv(slot)) begin
          slot_snooped[slot] <= 1'b1;
        end
        if (dat_trk_evt_valid && dat_trk_evt.agent == agent_of_binv(
                slot
            ) && dat_trk_evt.kind == DEV_SNOOP_DATA && dat_trk_evt.pass_dirty) begin
          slot_dirty[slot] <= 1'b1;
        end
        if (trk_axi_aw_valid && axi_trk_aw_ready && trk_axi_aw.agent == agent_of_binv(slot)) begin
          slot_written[slot] <= 1'b1;
        end
        if (clear_now && dir_trk_req_ready && clear_slot == binv_idx_t'(slot)) begin
          slot_clear_sent[slot] <= 1'b1;
        end
        if (dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_CLEARED &&
            dir_trk_rsp.slot == binv_idx_t'(slot)) begin
          slot_started[slot] <= 1'b0;
        end
      end
    end
  end

  a_start_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> !binv_dir_busy[dir_binv_start.slot] &&
      !slot_started[dir_binv_start.slot]);
  a_start_unlocked_line :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> start_line_locked == '0);
  a_clear_completed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      clear_now |-> slot_started[clear_slot] && !slot_clear_sent[clear_slot] &&
      (slot_no_snoop[clear_slot] || slot_snooped[clear_slot]) &&
      (!slot_dirty[clear_slot] || slot_written[clear_slot]));
  a_cleared_after_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && dir_trk_rsp.result == DIR_RES_CLEARED |->
      slot_clear_sent[dir_trk_rsp.slot]);
  a_slot_job_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_snp_job_valid && snp_trk_job_ready && agent_is_binv(
      trk_snp_job.agent
  ) |-> slot_started[agent_binv(
      trk_snp_job.agent
  )] && !slot_snooped[agent_binv(
      trk_snp_job.agent
  )]);
  a_slot_write_no_bresp :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_axi_aw_valid && agent_is_binv(
      trk_axi_aw.agent
  ) |-> !trk_axi_aw.want_bresp);

  // CompAck hand-over: one tracker a cycle, which has only the CompAck left,
  // and whose lock goes to the entry with no cycle between
  a_handover_one :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(handover_here));
  a_handover_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (handover_here & ~(entry_handover_ready | entry_stream_ready | streaming)) == '0);

  // A stream that claimed at its first beat hands over at its last, which
  // nothing holds back. A loss seen between the beats is never sent to the
  // port by the tracker and goes to the entry with the hand-over.
  logic [NUM_TRK-1:0] streaming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming <= '0;
    end else begin
      streaming <= (streaming | stream_claim_here) & ~handover_here;
    end
  end

  a_owed_only_streaming :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (handover_here & entry_reinstall_owed & ~streaming) == '0);
  a_no_reinstall_streaming :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && dir_trk_req_ready && !trk_dir_req.client_ack &&
      (trk_dir_req.op == DIR_OP_REINSTALL) |-> !streaming[trk_dir_req.trk]);

  logic     handover_q;
  ack_idx_t handover_entry_q;
  loc_t     handover_loc_q;

  always_ff @(posedge clk) begin
    handover_q       <= handover_valid;
    handover_entry_q <= handover_entry;
    handover_loc_q   <= trk_dir_lock[handover_trk].loc;
  end

  a_handover_lock :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      handover_q |-> trk_dir_lock[NUM_TRK+handover_entry_q].loc == handover_loc_q);
  a_free_is_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_csr_active <= (TRK_W + 1)'(NUM_TRK));

  // ==========================================================================
  // Snoop job budget
  // ==========================================================================

  a_job_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) job_push_valid |-> job_push_ready);
  a_lookup_budget :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && (trk_dir_req.op == DIR_OP_LOOKUP) |->
      (lookups_out + (SNP_JOB_W + 2)'(jobs_held) + (SNP_JOB_W + 2)'(binv_jobs_held)) <
      (SNP_JOB_W + 2)'(snp_trk_free_jobs));
  a_lookups_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      lookups_out <= (SNP_JOB_W + 2)'(NUM_SNP_JOBS));

  // At most one atomic holds one of its two buffer lines, so atomics never
  // take every line between them
  a_amo_partial_one :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(entry_amo_partial));

  // A run is for an atomic in its flow, and its done pulse names such a tracker
  a_amo_run_atomic :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid |->
      in_flow[trk_dat_amo.trk] && op_is_atomic(
      entry_opcode[trk_dat_amo.trk]
  ) && (trk_dat_amo.opcode == entry_opcode[trk_dat_amo.trk]));
  a_amo_done_atomic :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_trk_amo_done_valid |->
      in_flow[dat_trk_amo_done_trk] && op_is_atomic(
      entry_opcode[dat_trk_amo_done_trk]
  ));
  a_amo_want_atomic :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      entry_amo_want != '0 |-> trk_dat_amo_valid);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        trk_req_free,
        rsp_out_valid,
        trk_dir_req_valid,
        trk_dir_kill,
        trk_snp_job_valid,
        trk_dat_alloc_valid,
        trk_dat_send_valid,
        trk_dat_free_valid,
        trk_dat_amo_valid,
        trk_axi_ar_valid,
        trk_axi_aw_valid,
        trk_csr_unexp_valid,
        trk_csr_active,
        binv_dir_busy
      }
  ));

  // ==========================================================================
  // Ownership of trackers and slots
  // ==========================================================================

  // A slot is busy exactly from its start to its CLEARED, and sends one clear
  // for each start
  logic [NUM_BINV-1:0] slot_clear_out;
  logic                clear_accept;
  logic                cleared_answer;

  assign clear_accept = trk_dir_req_valid && dir_trk_req_ready && (trk_dir_req.op == DIR_OP_CLEAR);
  assign cleared_answer = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_clear_out <= '0;
    end else begin
      if (cleared_answer) begin
        slot_clear_out[dir_trk_rsp.slot] <= 1'b0;
      end
      if (clear_accept) begin
        slot_clear_out[trk_dir_req.slot] <= 1'b1;
      end
    end
  end

  a_start_free_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> !binv_dir_busy[dir_binv_start.slot]);
  a_clear_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      clear_accept |-> binv_dir_busy[trk_dir_req.slot] && !slot_clear_out[trk_dir_req.slot]);
  a_cleared_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cleared_answer |-> binv_dir_busy[dir_trk_rsp.slot] && slot_clear_out[dir_trk_rsp.slot]);

  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_slot_span
    a_busy_from_start :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !binv_dir_busy[slot] ##1 binv_dir_busy[slot] |->
        $past(dir_binv_start_valid && (dir_binv_start.slot == binv_idx_t'(slot))));
    a_free_at_cleared :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        binv_dir_busy[slot] ##1 !binv_dir_busy[slot] |->
        $past(cleared_answer && (dir_trk_rsp.slot == binv_idx_t'(slot))));
  end

  // ==========================================================================
  // Wake-up of parked and waiting lookups
  // ==========================================================================

  // A parked or waiting tracker asks for the port in the cycle after its wake
  // event and keeps asking until it is accepted. The round-robin pick then
  // lets at most NUM_TRK - 1 lookups of other trackers pass it.
  binv_idx_t wait_slot_seen[NUM_TRK];
  int        passed_by     [NUM_TRK];

  always_ff @(posedge clk) begin
    if (dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_WAIT) && !dir_trk_rsp.client_ack) begin
      wait_slot_seen[dir_trk_rsp.trk] <= dir_trk_rsp.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!rst_n || !entry_lookup_prio[index] || lookup_accepted[index]) begin
        passed_by[index] <= 0;
      end else if (lookup_accepted != '0) begin
        passed_by[index] <= passed_by[index] + 1;
      end
    end
  end

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_wake
    logic owner_cleared;

    assign owner_cleared = cleared_answer && dir_trk_rsp.owner_valid && !dir_trk_rsp.client_ack &&
        (dir_trk_rsp.trk == trk_idx_t'(index));

    a_wake_parked :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (entry_phase[index] == PH_PARK_RETRY) && wake_q |=> entry_lookup_prio[index]);
    a_wake_waiting :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (entry_phase[index] == PH_WAIT_SLOT) && cleared_q[wait_slot_seen[index]] |=>
        entry_lookup_prio[index]);
    a_wake_owner :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (entry_phase[index] == PH_PARK_OWNER) && owner_cleared |=> entry_lookup_prio[index]);
    a_prio_held :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        entry_lookup_prio[index] && !lookup_accepted[index] && !req_trk_alloc.valid |=>
        entry_lookup_prio[index]);
    a_prio_passed :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        passed_by[index] <= NUM_TRK - 1);
  end

  // ==========================================================================
  // Stash offers
  // ==========================================================================

  // Comp sent to the requester, offer open at the snoop engine, and Evict of
  // t in the directory, per tracker
  logic [NUM_TRK-1:0] comp_out;
  logic [NUM_TRK-1:0] offer_open;
  logic               offer_fire;
  logic               evict_lookup;
  logic               evict_accept;
  logic               evict_answer;

  assign offer_fire = trk_snp_offer_valid && snp_trk_offer_ready;

  // An Evict lookup made by a tracker that is not itself an Evict, and not
  // by a new request on the fast path
  assign evict_lookup = trk_dir_req_valid && (trk_dir_req.op == DIR_OP_LOOKUP) &&
      !trk_dir_req.client_ack && (trk_dir_req.opcode == REQ_EVICT) &&
      (entry_opcode[trk_dir_req.trk] != REQ_EVICT) &&
      !(req_trk_alloc.valid && (req_trk_alloc.trk == trk_dir_req.trk));
  assign evict_accept = evict_lookup && dir_trk_req_ready;
  assign evict_answer = dir_trk_rsp_valid && !dir_trk_rsp.client_ack &&
      (dir_trk_rsp.result != DIR_RES_CLEARED) && evict_out[dir_trk_rsp.trk];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_out   <= '0;
      offer_open <= '0;
      evict_out  <= '0;
    end else begin
      for (int index = 0; index < NUM_TRK; index++) begin
        if (rsp_sent[index] && (entry_rsp_opcode[index] == RSP_COMP)) begin
          comp_out[index] <= 1'b1;
        end
      end
      if (req_trk_alloc.valid) begin
        comp_out[req_trk_alloc.trk] <= 1'b0;
      end
      if (snp_trk_answer_valid) begin
        offer_open[snp_trk_answer.trk] <= 1'b0;
      end
      if (offer_fire) begin
        offer_open[trk_snp_offer.trk] <= 1'b1;
      end
      if (evict_answer) begin
        evict_out[dir_trk_rsp.trk] <= 1'b0;
      end
      if (evict_accept) begin
        evict_out[trk_dir_req.trk] <= 1'b1;
      end
    end
  end

  a_offer_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_snp_offer_valid && !snp_trk_offer_ready |=> trk_snp_offer_valid && $stable(
      trk_snp_offer
  ));
  a_offer_after_comp :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_snp_offer_valid |-> comp_out[trk_snp_offer.trk]);
  a_offer_one_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      offer_fire |-> !offer_open[trk_snp_offer.trk]);
  a_offer_stash :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_snp_offer_valid |-> !trk_req_free[trk_snp_offer.trk] &&
      (trk_snp_offer.tgt == entry_stash_tgt[trk_snp_offer.trk]) &&
      (trk_snp_offer.line == haz_trk_line[trk_snp_offer.trk]));
  a_answer_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_trk_answer_valid |-> offer_open[snp_trk_answer.trk]);

  // The second operation of a write stash is an Evict of t, sent while the
  // tracker holds its lock, and it is the only Evict a tracker makes for
  // another request
  a_evict_from_stash :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evict_lookup |-> op_is_stash_write(entry_opcode[trk_dir_req.trk]) &&
      in_flow[trk_dir_req.trk] && locked[trk_dir_req.trk] &&
      (trk_dir_req.src_id == node_id_t'(entry_stash_tgt[trk_dir_req.trk])));
  a_evict_one :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evict_accept |-> !evict_out[trk_dir_req.trk]);

  // A write stash goes ahead only as a lookup from t, and a StashOnce looks
  // up only after its accept, as the read
  a_stash_lookup_from_target :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && (trk_dir_req.op == DIR_OP_LOOKUP) && !trk_dir_req.client_ack &&
      op_is_stash_write(trk_dir_req.opcode) &&
      !(req_trk_alloc.valid && (req_trk_alloc.trk == trk_dir_req.trk)) |->
      (trk_dir_req.src_id == node_id_t'(entry_stash_tgt[trk_dir_req.trk])));
  a_no_stash_once_lookup :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid && !trk_dir_req.client_ack && (trk_dir_req.op != DIR_OP_CLEAR) |->
      !op_is_stash_once(trk_dir_req.opcode));

endmodule

bind mhn_trk mhn_trk_chk u_mhn_trk_chk (
    .*,
    .lookups_out   (u_lookup.lookups_out_q),
    .job_push_valid(u_port.job_push_valid),
    .job_push_ready(u_port.job_push_ready)
);
