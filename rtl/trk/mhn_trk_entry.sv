// ============================================================================
// mhn_trk_entry.sv : State and requests of one tracker
// ============================================================================

module mhn_trk_entry
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation and ordering
    input logic     alloc_valid,
    input req_op_e  alloc_opcode,
    input node_id_t alloc_src_id,
    input txn_id_t  alloc_txn_id,
    input trk_amo_t alloc_amo,
    input logic     alloc_chained,
    input logic     alloc_lookup_accepted,
    input logic     haz_woken,

    // Wake events, registered, and the CLEARED slots of the last cycles
    input logic                wake_event,
    input logic [NUM_BINV-1:0] cleared_event,
    input logic [NUM_BINV-1:0] cleared_recent,

    // Directory
    input logic          lookup_accepted,
    input logic          lookup_plain,
    input logic          dir_rsp_valid,
    input dir_res_e      dir_result,
    input loc_t          dir_loc,
    input trk_flow_t     dir_flow,
    input trk_flow_var_e dir_flow_var,
    input logic          dir_has_snoop,
    input logic          dir_binv_owner,
    input binv_idx_t     dir_slot,
    input state_t        dir_next,

    // Lost entries
    input logic         lost_valid,
    input dir_ecc_log_t lost,
    input set_idx_t     own_set,
    input logic         fast_ar_accepted,

    // Purge operation accepted at the directory port
    input logic     purge_valid,
    input set_idx_t purge_set,
    input core_id_t purge_core,

    // Snoop engine
    input logic job_at_head,
    input logic job_sent,
    input logic snp_done_valid,
    input logic snp_any_fwded,
    input logic snp_any_data,

    // Data buffer and memory
    input logic                     buf_granted,
    input logic      [DATBUF_W-1:0] buf_grant_line,
    input logic                     dat_evt_valid,
    input dat_evt_e                 dat_evt_kind,
    input cstate_e                  dat_evt_resp,
    input logic                     dat_evt_pass_dirty,
    input resp_err_e                dat_evt_err,
    input logic                     ar_accepted,
    input logic                     aw_accepted,
    input logic                     send_accepted,
    input logic                     free_sent,
    input logic                     bresp_valid,
    input resp_err_e                bresp_err,

    // Atomic run
    input logic amo_partial_any,
    input logic amo_accepted,
    input logic amo_finished,

    // Requester
    input logic rsp_sent,
    input logic comp_ack,
    input logic handed_over,
    input logic stream_claimed,

    // Stash offer
    input  logic    offer_taken,
    input  logic    answer_valid,
    input  logic    answer_accept,
    input  txn_id_t answer_txn,
    output logic    offer_want,

    // State
    output trk_phase_e     phase,
    output logic           idle,
    output logic           release_now,
    output logic           lookup_new,
    output logic           lookup_prio,
    output dir_op_e        dir_op,
    output trk_reinstall_e reinstall,
    output state_t         state,
    output logic           expects_ack,
    output logic           lock_dropped,
    output logic           handover_ready,
    output logic           stream_ready,
    output logic           reinstall_owed,

    // Requests
    output logic      buf_want,
    output logic      ar_want,
    output logic      aw_want,
    output logic      send_want,
    output logic      free_want,
    output buf_kind_t buf_kind,
    output logic      amo_want,
    output logic      amo_partial,
    output logic      rsp_want,
    output rsp_op_e   rsp_opcode,
    output resp_err_e rsp_err,

    // Fields
    output req_op_e                  opcode,
    output node_id_t                 src_id,
    output txn_id_t                  txn_id,
    output cstate_e                  grant,
    output resp_err_e                data_err,
    output logic                     buf_held,
    output logic      [DATBUF_W-1:0] buf_line,
    output logic      [DATBUF_W-1:0] operand_line,
    output logic      [DATBUF_W-1:0] send_line,
    output logic      [DATBUF_W-1:0] free_line,
    output trk_amo_t                 amo,
    output logic                     owner_data,
    output logic                     to_buffer,
    output logic                     want_bresp,
    output loc_t                     loc,
    output req_op_e                  lookup_opcode,
    output node_id_t                 lookup_src_id,
    output core_id_t                 stash_tgt
);

  // ==========================================================================
  // Registers
  // ==========================================================================

  trk_phase_e     phase_q;
  trk_flow_var_e  flow_var_q;
  trk_flow_t      flow_q;
  trk_prog_t      prog_q;
  trk_prog_t      prog_next;
  trk_amo_prog_t  amo_q;
  trk_amo_prog_t  amo_next;
  // verilator lint_off UNUSEDSIGNAL
  // The pad bit only fills the state register
  trk_amo_state_t amo_state;
  // verilator lint_on UNUSEDSIGNAL
  loc_t           loc_q;
  loc_t           loc_next;
  binv_idx_t      wait_slot;
  logic           woken;
  req_op_e        opcode_q;
  node_id_t       src_id_q;
  txn_id_t        txn_id_q;
  state_t         state_q;
  trk_reinstall_e reinstall_q;
  logic           lookup_done;
  logic           lookup_sent;
  logic           reinstall_sent;
  logic           reinstall_idle;
  logic           streaming_q;

  logic           in_flow;
  logic           dir_done;
  logic           dir_park;
  logic           dir_wait;
  logic           dir_cleared;
  logic           dir_replay;
  logic           atomic_q;
  logic           snoop_finished;
  logic           need_send;
  logic           write_settled;
  logic           data_expected;
  logic           rsp1_want;
  logic           comp2_want;
  logic           dir_to_buffer;
  logic           old_buf_want;
  logic           operand_buf_want;
  logic           amo_load;
  logic           old_free_want;
  logic           operand_free_want;
  logic           amo_send_want;

  if ($bits(trk_amo_state_t) != $bits(state_t)) begin : gen_amo_state_width
    $error("mhn_trk_entry: the atomic fields do not fill the state register");
  end

  // ==========================================================================
  // Flow conditions
  // ==========================================================================

  assign in_flow = (phase_q == PH_FLOW);
  assign dir_done = dir_rsp_valid && (dir_result == DIR_RES_DONE);
  assign lookup_done = dir_done && (phase_q == PH_DIR);
  assign dir_park = dir_rsp_valid && (dir_result == DIR_RES_PARK);
  assign dir_wait = dir_rsp_valid && (dir_result == DIR_RES_WAIT);
  assign dir_cleared = dir_rsp_valid && (dir_result == DIR_RES_CLEARED);
  assign dir_replay = dir_rsp_valid && (dir_result == DIR_RES_REPLAY);
  assign atomic_q = op_is_atomic(opcode_q);
  assign dir_to_buffer = trk_flow_to_buffer(dir_flow);

  // Flow fields and atomic progress are rebuilt from narrower registers
  assign flow_q = in_flow ? trk_flow_unpack(opcode_q, flow_var_q) : trk_flow_refused();
  assign amo_state = trk_amo_state_t'(state_q);
  assign amo_q = atomic_q ? amo_state.prog : '0;

  assign snoop_finished = !prog_q.job_wait && !prog_q.snp_wait;
  assign to_buffer = trk_flow_to_buffer(flow_q) || (in_flow && atomic_q);
  assign need_send = !flow_q.data_from_req && !prog_q.snp_fwded && (to_buffer || prog_q.snp_data);
  assign write_settled = !prog_q.dirty || prog_q.aw_done;
  assign data_expected = flow_q.data_from_req || to_buffer;

  // ==========================================================================
  // Stash
  // ==========================================================================

  logic stash_accept;
  logic once_decline;
  logic evict_want;
  logic evict_answer;
  logic stash_write;
  logic stash_write_hold;
  logic stash_finish_hold;
  logic stash_no_reinstall;
  logic stash_comp_done;

  assign stash_comp_done = (phase_q == PH_STASH) ? prog_q.rsp1_done : prog_q.comp2_done;

  // A lost-entry hit is masked while the Evict is due, so the Evict waits on
  // the registered re-install state alone, which keeps the lost-entry compare
  // off the lookup priority.
  logic reinstall_quiet;

  assign reinstall_quiet = (reinstall_q == RI_IDLE);

  mhn_trk_stash u_stash (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .finish         (release_now || handed_over),
      .phase          (phase_q),
      .opcode         (opcode_q),
      .state          (state_q),
      .comp_done      (stash_comp_done),
      .reinstall_idle (reinstall_quiet),
      .offer_taken    (offer_taken),
      .answer_valid   (answer_valid),
      .answer_accept  (answer_accept),
      .offer_want     (offer_want),
      .tgt            (stash_tgt),
      .accept_now     (stash_accept),
      .once_decline   (once_decline),
      .lookup_accepted(lookup_accepted),
      .dir_rsp_valid  (dir_rsp_valid),
      .dir_result     (dir_result),
      .evict_want     (evict_want),
      .evict_answer   (evict_answer),
      .write_live     (stash_write),
      .write_hold     (stash_write_hold),
      .finish_hold    (stash_finish_hold),
      .no_reinstall   (stash_no_reinstall)
  );

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Lines go to trackers whose snoop job has left, or to the job at the head
  // of the queue when its snoop may return data. A line is then never held
  // by a tracker waiting behind the queue head.
  // An atomic takes its old line first and its operand line next. Only one
  // atomic at a time may hold one line of the two, so that atomics that each
  // hold a line never take every line of the buffer.
  assign old_buf_want = in_flow && prog_q.buf_need &&
      (!prog_q.job_wait || (flow_q.snp_owner_data && job_at_head)) &&
      !(atomic_q && amo_partial_any);
  assign operand_buf_want = in_flow && amo_q.operand_need && prog_q.buf_held;
  assign buf_want = old_buf_want || operand_buf_want;
  assign amo_partial = in_flow && prog_q.buf_held && amo_q.operand_need;

  // A line takes write data for a write and snoop data where the snoop allows
  // it. The operand line of an atomic takes write data alone.
  assign buf_kind.write = !prog_q.buf_need || (flow_q.data_from_req && !atomic_q);
  assign buf_kind.snoop = prog_q.buf_need && flow_q.snp_owner_data;

  // The old line of an atomic is read from memory into the buffer only
  assign ar_want = in_flow && prog_q.ar_need && (!atomic_q || prog_q.buf_held);

  // The ALU runs once every copy is gone and both lines are in
  assign amo_want = in_flow && atomic_q && !amo_q.amo_sent && snoop_finished &&
      amo_q.operand_held && amo_q.operand_in && prog_q.buf_held && prog_q.data_in;
  assign amo_load = (opcode_q != REQ_ATOMIC_STORE);

  assign aw_want = in_flow && prog_q.buf_held && snoop_finished && prog_q.data_in &&
      prog_q.dirty && !prog_q.aw_done && (!atomic_q || amo_q.amo_done) && !stash_write_hold;

  // A line that is both written and sent goes to AXI first, so that the send
  // can always give the line up. The CompData of an atomic is its operand
  // line, which holds the old value after the run, and it follows the BRESP.
  assign amo_send_want = in_flow && atomic_q && amo_load && amo_q.operand_held &&
      amo_q.amo_done && prog_q.bresp_got;
  assign send_want = (in_flow && prog_q.buf_held && snoop_finished && need_send &&
      prog_q.data_in && write_settled) || amo_send_want;
  assign send_line = atomic_q ? amo_q.operand_line : prog_q.buf_line;

  assign old_free_want = in_flow && prog_q.buf_held && snoop_finished && !need_send &&
      (prog_q.data_in ? write_settled : !data_expected) && (!atomic_q || amo_q.amo_done);
  assign operand_free_want = in_flow && atomic_q && !amo_load && amo_q.operand_held &&
      amo_q.amo_done;
  assign free_want = old_free_want || operand_free_want;
  assign free_line = old_free_want ? prog_q.buf_line : amo_q.operand_line;

  // Responses on RSP out
  always_comb begin
    rsp1_want = 1'b0;
    if (in_flow && !prog_q.rsp1_done) begin
      if (flow_q.first_rsp == RSP1_COMP) begin
        rsp1_want = snoop_finished;
      end else begin
        rsp1_want = prog_q.buf_held && (!atomic_q || amo_q.operand_held);
      end
    end
  end

  // The Comp of a write stash goes once the write is safe, not at its BRESP.
  // A StashOnce sends its Comp I before any lookup.
  logic stash_comp_ready;
  logic once_comp_want;

  assign stash_comp_ready = snoop_finished && prog_q.data_in &&
      ((opcode_q == REQ_WRITE_UNIQUE_FULL_STASH) || prog_q.aw_done);
  assign comp2_want = in_flow && prog_q.rsp1_done && !prog_q.comp2_done &&
      (stash_write ? stash_comp_ready : prog_q.bresp_got) && !(atomic_q && amo_load);
  assign once_comp_want = (phase_q == PH_STASH) && !prog_q.rsp1_done;
  assign rsp_want = rsp1_want || comp2_want || once_comp_want;

  always_comb begin
    rsp_opcode = RSP_COMP;
    if (!comp2_want) begin
      unique case (flow_q.first_rsp)
        RSP1_COMP_DBID: rsp_opcode = RSP_COMP_DBID;
        RSP1_DBID:      rsp_opcode = RSP_DBID;
        default:        rsp_opcode = RSP_COMP;
      endcase
    end
  end

  assign rsp_err = (rsp_opcode == RSP_COMP) ? prog_q.err : ERR_OK;

  // ==========================================================================
  // Release
  // ==========================================================================

  logic flow_finished;

  assign flow_finished = in_flow && reinstall_idle && prog_q.rsp1_done && prog_q.comp2_done &&
      snoop_finished && !prog_q.buf_need && !prog_q.buf_held && !prog_q.ar_need &&
      !amo_q.operand_need && !amo_q.operand_held && (!flow_q.wait_comp_ack || prog_q.comp_ack) &&
      !stash_finish_hold;

  // A finished flow with a main-array lock hides the lock and keeps the line
  // for LOST_WATCH cycles, and for as long as lost pulses follow, because a
  // row read while the lock was visible can still report its way lost. A hit
  // in that time takes the tracker back to a re-install.
  localparam int SlotCountW = (BINV_W > LOST_WATCH_W) ? BINV_W : LOST_WATCH_W;

  logic                    watch_needed;
  logic                    watching;
  logic                    watch_q;
  logic [  SlotCountW-1:0] slot_count_q;
  logic [LOST_WATCH_W-1:0] watch_count;

  assign watch_needed = loc_q.valid && !loc_q.in_vic;
  assign release_now = (flow_finished &&
      (!watch_needed || (watch_q && (watch_count == '0) && !lost_valid))) || once_decline;
  assign watching = flow_finished && !release_now && watch_needed;

  // One register holds the woken flag in bit 0 from the sending of a lookup
  // or re-install to its answer, the slot from a WAIT to its CLEARED, and the
  // watch count while a finished tracker hides its lock. The three spans
  // never overlap, so none of the values is needed while another is held.
  assign watch_count = LOST_WATCH_W'(slot_count_q);
  assign wait_slot = binv_idx_t'(slot_count_q);
  assign woken = slot_count_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      slot_count_q <= '0;
    end else begin
      watch_q <= watching;
      if (dir_wait) begin
        slot_count_q <= SlotCountW'(dir_slot);
      end else if (lookup_sent || reinstall_sent) begin
        slot_count_q <= '0;
      end else if (((phase_q == PH_DIR) || (reinstall_q == RI_DIR)) && wake_event) begin
        slot_count_q <= SlotCountW'(1);
      end else if (watching && !watch_q) begin
        slot_count_q <= SlotCountW'(LOST_WATCH - 1);
      end else if (watching && (watch_count != '0)) begin
        slot_count_q <= slot_count_q - 1'b1;
      end
    end
  end

  assign expects_ack = in_flow && flow_q.wait_comp_ack && !prog_q.comp_ack;

  // Nothing but the CompAck is left once the response that it acknowledges
  // leaves: a Comp on RSP out, CompData from the buffer or CompData streamed
  // from memory. Forwarded reads keep the tracker, whose index went out in
  // the forwarding snoop.
  logic ack_only_left;

  assign ack_only_left = in_flow && flow_q.wait_comp_ack && !prog_q.comp_ack &&
      (flow_q.first_rsp != RSP1_FWD) && !prog_q.snp_fwded && snoop_finished &&
      !prog_q.buf_need && !prog_q.ar_need && prog_q.comp2_done;

  assign handover_ready = ack_only_left && reinstall_idle &&
      ((rsp1_want && (flow_q.first_rsp == RSP1_COMP) && !prog_q.buf_held) ||
       (send_want && prog_q.rsp1_done));

  assign stream_ready = ack_only_left && reinstall_idle && !prog_q.buf_held && prog_q.rsp1_done && !to_buffer;

  // Completion and a moved lock both free a location that a parked tracker
  // may be waiting for
  assign lock_dropped = loc_q.valid && !watch_q &&
      (flow_finished || (dir_done && !evict_answer && (dir_loc != loc_q)));

  // ==========================================================================
  // Phase
  // ==========================================================================

  mhn_trk_phase u_phase (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (alloc_valid),
      .alloc_opcode         (alloc_opcode),
      .alloc_chained        (alloc_chained),
      .alloc_lookup_accepted(alloc_lookup_accepted),
      .haz_woken            (haz_woken),
      .opcode               (opcode_q),
      .stash_accept         (stash_accept),
      .once_decline         (once_decline),
      .release_now          (release_now),
      .handed_over          (handed_over),
      .lookup_accepted      (lookup_accepted),
      .dir_done             (dir_done),
      .dir_park             (dir_park),
      .dir_wait             (dir_wait),
      .dir_cleared          (dir_cleared),
      .dir_replay           (dir_replay),
      .dir_binv_owner       (dir_binv_owner),
      .dir_slot             (dir_slot),
      .woken                (woken),
      .wake_event           (wake_event),
      .cleared_event        (cleared_event),
      .cleared_recent       (cleared_recent),
      .wait_slot            (wait_slot),
      .phase                (phase_q)
  );

  // ==========================================================================
  // Re-install
  // ==========================================================================

  mhn_trk_reinstall u_reinstall (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .handed_over       (handed_over),
      .stream_claimed    (stream_claimed),
      .in_flow           (in_flow),
      .stash_no_reinstall(stash_no_reinstall),
      .loc               (loc_q),
      .lost_valid        (lost_valid),
      .lost              (lost),
      .own_set           (own_set),
      .lookup_accepted   (lookup_accepted),
      .dir_done          (dir_done),
      .dir_park          (dir_park),
      .dir_wait          (dir_wait),
      .dir_cleared       (dir_cleared),
      .dir_replay        (dir_replay),
      .dir_binv_owner    (dir_binv_owner),
      .dir_slot          (dir_slot),
      .woken             (woken),
      .wake_event        (wake_event),
      .cleared_event     (cleared_event),
      .cleared_recent    (cleared_recent),
      .wait_slot         (wait_slot),
      .reinstall         (reinstall_q),
      .reinstall_idle    (reinstall_idle),
      .reinstall_owed    (reinstall_owed),
      .streaming         (streaming_q)
  );

  // ==========================================================================
  // Flow and progress
  // ==========================================================================

  always_comb begin
    prog_next = prog_q;
    amo_next  = amo_q;
    loc_next  = loc_q;

    // Allocation: the flow is set by the lookup
    if (alloc_valid) begin
      prog_next            = '0;
      amo_next             = '0;
      prog_next.comp2_done = 1'b1;
      prog_next.err        = op_is_stash_once(alloc_opcode) ? ERR_OK : ERR_NDERR;
    end

    if ((phase_q == PH_STASH) && rsp_sent) begin
      prog_next.rsp1_done = 1'b1;
    end

    // Lookup done
    if (lookup_done) begin
      prog_next = '0;
      amo_next = '0;
      prog_next.job_wait = dir_has_snoop;
      prog_next.snp_wait = dir_has_snoop;
      prog_next.buf_need = dir_flow.snp_owner_data || dir_flow.data_from_req || dir_to_buffer;
      prog_next.ar_need = (dir_flow.mem_read == MRD_DIRECT) && !dir_to_buffer && !fast_ar_accepted;
      prog_next.rsp1_done  = (dir_flow.first_rsp == RSP1_COMP_DATA) ||
          (dir_flow.first_rsp == RSP1_FWD);
      prog_next.comp2_done = (dir_flow.first_rsp != RSP1_DBID);
      // An atomic with nothing to snoop reads its old line once the line is held
      amo_next.operand_need = atomic_q;
      prog_next.ar_need = prog_next.ar_need || (atomic_q && !dir_has_snoop);
      loc_next = dir_loc;
    end

    // The location freed by a back-invalidation is kept for its owner, and a
    // re-install moves the lock to where the line now lives
    if (dir_cleared || (dir_done && in_flow && (reinstall_q == RI_DIR))) begin
      loc_next = dir_loc;
    end

    if (in_flow) begin
      // Snoop engine
      if (job_sent) begin
        prog_next.job_wait = 1'b0;
      end
      if (snp_done_valid) begin
        prog_next.snp_wait  = 1'b0;
        prog_next.snp_fwded = snp_any_fwded;
        prog_next.snp_data  = snp_any_data && flow_q.snp_owner_data;
        if ((flow_q.mem_read == MRD_IF_NODATA) && !snp_any_fwded &&
            !(snp_any_data && flow_q.snp_owner_data)) begin
          prog_next.ar_need = 1'b1;
        end
      end

      // Buffer line
      if (buf_granted && !prog_q.buf_need) begin
        amo_next.operand_need = 1'b0;
        amo_next.operand_held = 1'b1;
        amo_next.operand_line = buf_grant_line;
      end else if (buf_granted) begin
        prog_next.buf_need = 1'b0;
        prog_next.buf_held = 1'b1;
        prog_next.buf_line = buf_grant_line;
        if (to_buffer && (flow_q.mem_read != MRD_IF_NODATA)) begin
          prog_next.ar_need = 1'b1;
        end
      end

      // The operand goes to the operand line, the old line comes from the
      // owner or from memory, and a failed read leaves nothing to write
      if (dat_evt_valid && atomic_q) begin
        unique case (dat_evt_kind)
          DEV_WRITE_DATA: amo_next.operand_in = 1'b1;
          DEV_SNOOP_DATA: begin
            prog_next.data_in = 1'b1;
            prog_next.dirty   = 1'b1;
          end
          DEV_MEM_DATA: begin
            prog_next.data_in = 1'b1;
            prog_next.dirty   = (dat_evt_err == ERR_OK);
            prog_next.err     = dat_evt_err;
          end
          default:        ;
        endcase
      end else if (dat_evt_valid) begin
        unique case (dat_evt_kind)
          DEV_WRITE_DATA: begin
            if (flow_q.data_from_req) begin
              prog_next.data_in = 1'b1;
              prog_next.dirty   = (flow_q.first_rsp == RSP1_DBID) ||
                  (dat_evt_resp == ST_UD) || (dat_evt_resp == ST_SD);
            end
          end
          DEV_SNOOP_DATA: begin
            if (!flow_q.data_from_req) begin
              prog_next.data_in = 1'b1;
              prog_next.dirty   = dat_evt_pass_dirty;
              prog_next.err     = dat_evt_err;
            end
          end
          DEV_MEM_DATA: begin
            if (!flow_q.data_from_req) begin
              prog_next.data_in = 1'b1;
              prog_next.err     = dat_evt_err;
            end
          end
          default: ;
        endcase
      end
      // The CompData of an atomic and the free of its old line can be
      // accepted in the same cycle, so both are taken
      if (atomic_q && send_accepted) begin
        amo_next.operand_held = 1'b0;
        prog_next.comp2_done  = 1'b1;
      end
      if ((send_accepted && !atomic_q) || (free_sent && old_free_want)) begin
        prog_next.buf_held = 1'b0;
      end else if (free_sent) begin
        amo_next.operand_held = 1'b0;
      end

      // Atomic run
      if (amo_accepted) begin
        amo_next.amo_sent = 1'b1;
      end
      if (amo_finished) begin
        amo_next.amo_done = 1'b1;
        if (!prog_q.dirty) begin
          prog_next.bresp_got = 1'b1;
        end
      end

      // Memory
      if (ar_accepted) begin
        prog_next.ar_need = 1'b0;
      end
      if (aw_accepted) begin
        prog_next.aw_done = 1'b1;
      end
      if (bresp_valid) begin
        prog_next.bresp_got = 1'b1;
        prog_next.err       = bresp_err;
      end

      // Requester
      if (rsp_sent) begin
        if (comp2_want) begin
          prog_next.comp2_done = 1'b1;
        end else begin
          prog_next.rsp1_done = 1'b1;
        end
      end
      if (comp_ack) begin
        prog_next.comp_ack = 1'b1;
      end

      // An accepted write stash becomes the read by its target: the full
      // line goes from the buffer without a memory write, and the partial
      // line is read again from memory
      if (stash_write && stash_accept) begin
        prog_next.dirty = 1'b0;
        if (opcode_q == REQ_WRITE_UNIQUE_PTL_STASH) begin
          prog_next.ar_need   = 1'b1;
          prog_next.data_in   = 1'b0;
          prog_next.snp_data  = 1'b0;
          prog_next.snp_fwded = 1'b0;
        end
      end
    end

    // Release clears the lock in the next cycle, and so does a hand-over,
    // whose CompAck entry holds the lock from that cycle
    if (release_now || handed_over) begin
      prog_next = '0;
      amo_next  = '0;
      loc_next  = '0;
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '0;
      flow_var_q <= FV_PLAIN;
      prog_q     <= '0;
      loc_q      <= '0;
    end else begin
      // An atomic keeps its operand and progress where other flows keep the
      // state written
      if (alloc_valid) begin
        state_q <= state_t'(alloc_amo);
      end else if (atomic_q) begin
        state_q <= state_t'(trk_amo_state_t'{pad: '0, prog: amo_next, amo: amo_state.amo});
      end else if (lookup_done) begin
        state_q <= dir_next;
      end else if (in_flow && purge_valid && (purge_set == own_set)) begin
        // A re-install must not list a core that a purge of the set removed.
        // A write stash before its accept keeps t in the pointer, because
        // its offer and its Evict still name t.
        if (stash_write && (flow_var_q != FV_STASH_ACCEPTED)) begin
          if ((state_q.fmt == FMT_EX) && (shr_ptr(state_q.sharers, 0) == purge_core)) begin
            state_q.fmt <= FMT_INV;
          end
        end else begin
          state_q <= shr_remove(state_q, purge_core);
        end
      end
      if (lookup_done) begin
        flow_var_q <= dir_flow_var;
      end else if (stash_write && stash_accept) begin
        flow_var_q <= FV_STASH_ACCEPTED;
      end
      prog_q <= prog_next;
      loc_q  <= loc_next;
    end
  end

  // An event after the acceptance of a lookup or re-install may have come too
  // late for the locks that D1 read, so a PARK after one replays at once. The
  // lookup comes before the flow and the re-install within it, so one flag
  // serves both.
  assign lookup_sent = ((phase_q == PH_IDLE) && alloc_valid && !alloc_chained &&
                        alloc_lookup_accepted) ||
      (((phase_q == PH_LOOKUP_NEW) || (phase_q == PH_LOOKUP_WOKEN) ||
        (phase_q == PH_LOOKUP_REPLAY)) && lookup_accepted);
  assign reinstall_sent = (reinstall_q == RI_WANT) && lookup_accepted && !alloc_valid;

  // Request fields
  // A write stash whose lookup found stashing off is the plain write from
  // then on. An accept makes the tracker act for the target.
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      opcode_q <= (alloc_lookup_accepted && !alloc_chained && lookup_plain) ?
          op_stash_plain(alloc_opcode) : alloc_opcode;
      src_id_q <= alloc_src_id;
      txn_id_q <= alloc_txn_id;
    end else begin
      if (lookup_sent && lookup_plain) begin
        opcode_q <= op_stash_plain(opcode_q);
      end
      if (stash_accept) begin
        src_id_q <= node_id_t'(stash_tgt);
        txn_id_q <= answer_txn;
        if (phase_q == PH_STASH) begin
          opcode_q <= op_stash_plain(opcode_q);
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign phase = phase_q;
  assign idle = (phase_q == PH_IDLE);
  assign lookup_new = (phase_q == PH_LOOKUP_NEW);
  assign lookup_prio   = (phase_q == PH_LOOKUP_WOKEN) || (phase_q == PH_LOOKUP_REPLAY) ||
      ((reinstall_q == RI_WANT) && !streaming_q) || evict_want;
  assign dir_op = (reinstall_q == RI_WANT) ? DIR_OP_REINSTALL : DIR_OP_LOOKUP;
  assign reinstall = reinstall_q;
  assign state = (stash_write && (state_q.fmt == FMT_INV)) ? '0 : state_q;

  assign opcode = opcode_q;
  assign src_id = src_id_q;
  assign txn_id = txn_id_q;
  assign grant = flow_q.grant;
  assign data_err = prog_q.err;
  assign buf_held = prog_q.buf_held;
  assign buf_line = prog_q.buf_line;
  assign operand_line = amo_q.operand_line;
  assign amo = trk_amo_t'(state_q[$bits(trk_amo_t)-1:0]);
  assign owner_data = flow_q.snp_owner_data;
  assign want_bresp = (flow_q.first_rsp == RSP1_DBID) && !stash_write;
  assign loc = '{valid: loc_q.valid && !watch_q, in_vic: loc_q.in_vic, index: loc_q.index};

  // The second operation of a declined write stash is an Evict of t
  assign lookup_opcode = evict_want ? REQ_EVICT : opcode_q;
  assign lookup_src_id = evict_want ? node_id_t'(stash_tgt) : src_id_q;

endmodule
