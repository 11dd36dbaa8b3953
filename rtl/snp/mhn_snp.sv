// ============================================================================
// mhn_snp.sv : Snoop fan-out and response counting
// ============================================================================

module mhn_snp
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  slice_idx_t                      strap_slice_idx,
    input  node_id_t                        strap_node_id,
    input  logic                            trk_snp_job_valid,
    input  trk_snp_job_t                    trk_snp_job,
    output logic                            snp_trk_job_ready,
    output logic            [  SNP_JOB_W:0] snp_trk_free_jobs,
    output logic                            snp_out_valid,
    input  logic                            snp_out_ready,
    output snp_flit_t                       snp_out_flit,
    input  logic                            rsp_in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Snoop responses need neither DBID, pass_dirty nor err
    input  rsp_flit_t                       rsp_in_flit,
    input  logic                            dat_trk_evt_valid,
    input  dat_trk_evt_t                    dat_trk_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  node_id_t                        dat_snp_evt_src_id,
    output logic                            snp_trk_evt_valid,
    output logic                            snp_trk_done_valid,
    output snp_trk_done_t                   snp_trk_done,
    input  logic                            trk_snp_offer_valid,
    input  trk_snp_offer_t                  trk_snp_offer,
    output logic                            snp_trk_offer_ready,
    output logic                            snp_trk_answer_valid,
    output snp_trk_answer_t                 snp_trk_answer,
    input  logic            [NUM_CORES-1:0] csr_offline_mask,
    input  logic                            csr_stash_en,
    output logic                            snp_csr_stash_offer,
    output logic                            snp_csr_stash_accept,
    output logic                            snp_csr_stash_decline,
    output logic                            snp_csr_unexp_valid,
    output unexp_log_t                      snp_csr_unexp,
    output logic                            snp_csr_unexp_data_valid,
    output unexp_log_t                      snp_csr_unexp_data
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int GroupWidth = $clog2(GROUPS);
  localparam int NumPointers = 3;
  // A job reaches at most every core once
  localparam int CountWidth = $clog2(NUM_CORES + 1);
  localparam int SlotCountWidth = SNP_JOB_W + 1;

  typedef logic [GroupWidth-1:0] group_idx_t;
  typedef logic [GROUP_SIZE-1:0] group_cores_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'h0,
    SLOT_FANOUT = 2'h1,
    SLOT_WAIT   = 2'h2,
    SLOT_DONE   = 2'h3
  } slot_state_e;

  // Fan-out context of a slot. For a coarse job, sharers holds the groups not
  // yet loaded, and pending the cores of the current group. Otherwise pending
  // marks the pointers still to be snooped.
  typedef struct packed {
    agent_t       agent;
    snp_op_e      snp_op;
    logic         allows_data;
    logic         coarse;
    logic         owner_job;
    logic         skip_requester;
    sharers_t     sharers;
    group_idx_t   group;
    group_cores_t pending;
    node_id_t     req_id;
    txn_id_t      req_txn;
    line_t        line;
  } job_t;

  typedef struct packed {
    logic    any_fwded;
    logic    any_data;
    logic    any_dirty;
    cstate_e owner_final;
  } merge_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic core_live(core_id_t core, logic [NUM_CORES-1:0] offline,
                                     logic skip_requester, node_id_t req_id);
    return !offline[core] && !(skip_requester && (req_id == node_id_t'(core)));
  endfunction

  function automatic group_cores_t group_live(group_idx_t group, logic [NUM_CORES-1:0] offline,
                                              logic skip_requester, node_id_t req_id);
    group_cores_t live;
    for (int member = 0; member < GROUP_SIZE; member++) begin
      live[member] = core_live({group, 2'(member)}, offline, skip_requester, req_id);
    end
    return live;
  endfunction

  function automatic group_idx_t first_group(logic [GROUPS-1:0] groups);
    group_idx_t found;
    found = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (groups[group]) begin
        found = GroupWidth'(group);
      end
    end
    return found;
  endfunction

  function automatic logic [1:0] first_member(group_cores_t cores);
    logic [1:0] found;
    found = '0;
    for (int member = GROUP_SIZE - 1; member >= 0; member--) begin
      if (cores[member]) begin
        found = 2'(member);
      end
    end
    return found;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  slot_state_e                         slot_state      [NUM_SNP_JOBS];
  slot_state_e                         slot_next       [NUM_SNP_JOBS];
  job_t                                slot_job        [NUM_SNP_JOBS];
  count_t                              slot_count      [NUM_SNP_JOBS];
  merge_t                              slot_merge      [NUM_SNP_JOBS];

  logic           [  NUM_SNP_JOBS-1:0] slot_free;
  logic           [  NUM_SNP_JOBS-1:0] slot_free_next;
  logic           [  NUM_SNP_JOBS-1:0] slot_active;
  logic           [  NUM_SNP_JOBS-1:0] slot_done;
  logic           [  NUM_SNP_JOBS-1:0] slot_request;
  logic           [     SNP_JOB_W-1:0] alloc_slot;
  logic           [SlotCountWidth-1:0] free_jobs;
  logic           [SlotCountWidth-1:0] free_jobs_next;

  logic                                job_fire;
  job_t                                job_new;
  logic                                job_has_target;
  logic           [   NumPointers-1:0] pointer_live;
  logic           [        GROUPS-1:0] groups_live;
  group_idx_t                          job_first_group;

  logic                                out_free;
  logic                                out_is_offer;
  logic                                emit_fire;
  logic                                emit_send;
  logic                                emit_offline;
  logic           [  NUM_SNP_JOBS-1:0] emit_grant;
  logic           [     SNP_JOB_W-1:0] emit_slot;
  // verilator lint_off UNUSEDSIGNAL
  // The flit needs neither the skip flags nor the line offset
  job_t                                emit_job;
  pa_t                                 emit_line_pa;
  // verilator lint_on UNUSEDSIGNAL
  logic           [               1:0] emit_member;
  core_id_t                            emit_core;

  logic                                offer_valid;
  trk_snp_offer_t                      offer_held;
  logic                                offer_first;
  logic                                offer_pick;
  logic                                offer_load;
  logic                                offer_send;
  logic                                offer_sent;
  // verilator lint_off UNUSEDSIGNAL
  // The flit needs no line offset, and the open bits are for the checker
  pa_t                                 offer_line_pa;
  logic           [       NUM_TRK-1:0] offer_open;
  // verilator lint_on UNUSEDSIGNAL
  logic                                rsp_offer_open;
  logic                                answer_unexp;

  logic                                rsp_is_snoop;
  logic                                rsp_in_range;
  logic           [  NUM_SNP_JOBS-1:0] rsp_hit;
  logic                                rsp_unexpected;
  logic                                dat_is_snoop;
  logic           [  NUM_SNP_JOBS-1:0] dat_hit;
  logic                                dat_unexpected;

  logic                                done_fire;
  logic                                emit_any;
  logic                                done_any;
  logic           [  NUM_SNP_JOBS-1:0] done_grant;
  logic           [     SNP_JOB_W-1:0] done_slot;

  // ==========================================================================
  // Job intake
  // ==========================================================================

  always_comb begin
    for (int slot = 0; slot < NUM_SNP_JOBS; slot++) begin
      slot_free[slot]   = (slot_state[slot] == SLOT_FREE);
      slot_active[slot] = (slot_state[slot] == SLOT_FANOUT) || (slot_state[slot] == SLOT_WAIT);
      slot_done[slot]   = (slot_state[slot] == SLOT_DONE);
    end
  end

  always_comb begin
    alloc_slot = '0;
    for (int slot = NUM_SNP_JOBS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        alloc_slot = SNP_JOB_W'(slot);
      end
    end
  end

  // Ready follows the registered count, so it is low in reset
  assign snp_trk_job_ready = (free_jobs != '0);
  assign snp_trk_free_jobs = free_jobs;
  assign job_fire          = trk_snp_job_valid && snp_trk_job_ready;

  // Targets of the new job. The offline mask is sampled here for pointers,
  // and when each coarse group is loaded.
  always_comb begin
    job_new                = '0;
    job_new.agent          = trk_snp_job.agent;
    job_new.snp_op         = trk_snp_job.snp_op;
    job_new.allows_data    = trk_snp_job.snp_op inside {SNP_ONCE, SNP_SHARED_FWD, SNP_UNIQUE};
    job_new.owner_job      = (trk_snp_job.snp_tgt == TGT_OWNER);
    job_new.skip_requester = (trk_snp_job.snp_tgt == TGT_ALL_BUT_R);
    job_new.req_id         = trk_snp_job.req_id;
    job_new.req_txn        = trk_snp_job.req_txn;
    job_new.line           = trk_snp_job.line;
    job_new.sharers        = trk_snp_job.prior.sharers;

    for (int pointer = 0; pointer < NumPointers; pointer++) begin
      pointer_live[pointer] = core_live(
        shr_ptr(
          trk_snp_job.prior.sharers, pointer
        ),
        csr_offline_mask,
        job_new.skip_requester,
        trk_snp_job.req_id
      );
    end
    for (int group = 0; group < GROUPS; group++) begin
      groups_live[group] = trk_snp_job.prior.sharers[group] &&
          (group_live(GroupWidth'(group), csr_offline_mask, job_new.skip_requester,
                      trk_snp_job.req_id) != '0);
    end
    job_first_group = first_group(groups_live);

    if (trk_snp_job.snp_tgt == TGT_NONE) begin
      job_new.pending = '0;
    end else if (job_new.owner_job) begin
      // Only the EX owner pointer is snooped
      if (trk_snp_job.prior.fmt inside {FMT_EX, FMT_SH1, FMT_SH2, FMT_SH3}) begin
        job_new.pending = {3'b000, pointer_live[0]};
      end
    end else begin
      unique case (trk_snp_job.prior.fmt)
        FMT_EX, FMT_SH1: job_new.pending = {3'b000, pointer_live[0]};
        FMT_SH2:         job_new.pending = {2'b00, pointer_live[1:0]};
        FMT_SH3:         job_new.pending = {1'b0, pointer_live};
        FMT_COARSE: begin
          job_new.coarse = 1'b1;
          job_new.group = job_first_group;
          job_new.pending = group_live(job_first_group, csr_offline_mask, job_new.skip_requester,
                                       trk_snp_job.req_id) & {GROUP_SIZE{groups_live != '0}};
          job_new.sharers = '0;
          job_new.sharers[GROUPS-1:0] = groups_live & ~(GROUPS'(1) << job_first_group);
        end
        default:         job_new.pending = '0;
      endcase
    end
  end

  assign job_has_target = (job_new.pending != '0);

  // ==========================================================================
  // Fan-out: one snoop a cycle, slots served round-robin
  // ==========================================================================

  always_comb begin
    for (int slot = 0; slot < NUM_SNP_JOBS; slot++) begin
      slot_request[slot] = (slot_state[slot] == SLOT_FANOUT) && (slot_job[slot].pending != '0);
    end
  end

  assign out_free  = !snp_out_valid || snp_out_ready;

  // Jobs and the held offer take turns on SNP out while both wait
  assign offer_pick = offer_valid && (!emit_any || offer_first);
  assign offer_load = offer_pick && out_free;

  // A target marked offline since its job was loaded is passed over without a
  // snoop, so no snoop ever leaves for a core that is offline when it is sent.
  assign emit_offline = csr_offline_mask[emit_core];
  assign emit_fire    = emit_any && (emit_offline || (out_free && !offer_pick));
  assign emit_send    = emit_fire && !emit_offline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_first <= 1'b0;
    end else if (offer_load) begin
      offer_first <= 1'b0;
    end else if (emit_fire) begin
      offer_first <= 1'b1;
    end
  end

  mhn_rr_arb #(
      .N(NUM_SNP_JOBS)
  ) u_emit_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_request),
      .advance    (emit_fire),
      .grant_valid(emit_any),
      .grant      (emit_grant),
      .grant_index(emit_slot)
  );

  assign emit_job    = slot_job[emit_slot];
  assign emit_member = first_member(emit_job.pending);
  assign emit_line_pa = line_pa(emit_job.line, strap_slice_idx);

  always_comb begin
    if (emit_job.coarse) begin
      emit_core = {emit_job.group, emit_member};
    end else begin
      unique case (emit_member)
        2'd0:    emit_core = shr_ptr(emit_job.sharers, 0);
        2'd1:    emit_core = shr_ptr(emit_job.sharers, 1);
        default: emit_core = shr_ptr(emit_job.sharers, 2);
      endcase
    end
  end

  assign offer_line_pa = line_pa(offer_held.line, strap_slice_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_out_valid <= 1'b0;
      out_is_offer  <= 1'b0;
    end else if (out_free) begin
      snp_out_valid <= emit_send || offer_send;
      out_is_offer  <= offer_send;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_send) begin
      snp_out_flit.tgt_id     <= node_id_t'(offer_held.tgt);
      snp_out_flit.src_id     <= strap_node_id;
      snp_out_flit.txn_id     <= txn_id_t'(offer_held.trk);
      snp_out_flit.opcode     <= SNP_STASH;
      snp_out_flit.addr       <= offer_line_pa[PA_W-1:LINE_OFS_W];
      snp_out_flit.fwd_nid    <= '0;
      snp_out_flit.fwd_txn_id <= '0;
    end else if (emit_send) begin
      snp_out_flit.tgt_id <= node_id_t'(emit_core);
      snp_out_flit.src_id <= strap_node_id;
      snp_out_flit.txn_id <= agent_snp_txn(emit_job.agent);
      snp_out_flit.opcode <= emit_job.snp_op;
      snp_out_flit.addr   <= emit_line_pa[PA_W-1:LINE_OFS_W];
      if (emit_job.snp_op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) begin
        snp_out_flit.fwd_nid    <= emit_job.req_id;
        snp_out_flit.fwd_txn_id <= emit_job.req_txn;
      end else begin
        snp_out_flit.fwd_nid    <= '0;
        snp_out_flit.fwd_txn_id <= '0;
      end
    end
  end

  // ==========================================================================
  // Response matching
  // ==========================================================================

  assign rsp_is_snoop = rsp_in_valid &&
      ((rsp_in_flit.opcode == RSP_SNP_RESP) || (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED));
  assign rsp_in_range = snp_txn_known(rsp_in_flit.txn_id);
  assign dat_is_snoop = dat_trk_evt_valid && (dat_trk_evt.kind == DEV_SNOOP_DATA);

  // A response counts only against a slot with a snoop outstanding, and
  // snoop data only against a slot whose snoop allows data. When a response
  // and snoop data for one slot meet, the data needs a second snoop.
  // A snoop response to a tracker with an open offer answers the offer.
  always_comb begin
    for (int slot = 0; slot < NUM_SNP_JOBS; slot++) begin
      rsp_hit[slot] = rsp_is_snoop && rsp_in_range && !rsp_offer_open && slot_active[slot] &&
          (slot_job[slot].agent == snp_txn_agent(rsp_in_flit.txn_id)) && (slot_count[slot] != '0);
      dat_hit[slot] = dat_is_snoop && slot_active[slot] && slot_job[slot].allows_data &&
          (slot_job[slot].agent == dat_trk_evt.agent) &&
          (slot_count[slot] > count_t'(rsp_hit[slot]));
    end
  end

  assign rsp_unexpected = rsp_is_snoop && (rsp_hit == '0);
  assign dat_unexpected = dat_is_snoop && (dat_hit == '0);

  // Snoop data that answers no outstanding snoop is held back from the
  // trackers as well, so that a stray message changes no transaction. Data
  // for a SnpInvalidate or SnpUniqueFwd job is such a message, and the job
  // still waits for its SnpResp.
  assign snp_trk_evt_valid = dat_trk_evt_valid && !dat_unexpected;

  // Reports of a response and of snoop data
  assign snp_csr_unexp_valid = rsp_unexpected || answer_unexp;
  assign snp_csr_unexp.is_dat = 1'b0;
  assign snp_csr_unexp.src_id = rsp_in_flit.src_id;
  assign snp_csr_unexp.txn_id = rsp_in_flit.txn_id;
  assign snp_csr_unexp.opcode = rsp_in_flit.opcode;

  assign snp_csr_unexp_data_valid = dat_unexpected;
  assign snp_csr_unexp_data.is_dat = 1'b1;
  assign snp_csr_unexp_data.src_id = dat_snp_evt_src_id;
  assign snp_csr_unexp_data.txn_id = agent_snp_txn(dat_trk_evt.agent);
  assign snp_csr_unexp_data.opcode = dat_trk_evt.fwded ? 4'(DAT_SNP_RESP_DATA_FWDED) :
      4'(DAT_SNP_RESP_DATA);

  // ==========================================================================
  // Slots
  // ==========================================================================

  for (genvar slot = 0; slot < NUM_SNP_JOBS; slot++) begin : gen_slot
    logic                      accept_here;
    logic                      emit_here;
    logic                      sent_here;
    logic                      done_here;
    group_cores_t              pending_left;
    logic         [GROUPS-1:0] groups_left;
    group_idx_t                next_group;
    logic                      fanout_over;
    count_t                    count_next;
    job_t                      job_next;
    merge_t                    merge_next;

    assign accept_here = job_fire && (alloc_slot == SNP_JOB_W'(slot));
    assign emit_here = emit_fire && emit_grant[slot];
    assign sent_here = emit_send && emit_grant[slot];
    assign done_here = done_fire && done_grant[slot];

    // Next coarse group once the current one is used up
    assign pending_left = slot_job[slot].pending & ~(emit_here ? group_cores_t'(1) << first_member(
        slot_job[slot].pending
    ) : '0);
    assign groups_left = slot_job[slot].coarse ? slot_job[slot].sharers[GROUPS-1:0] : '0;
    assign next_group = first_group(groups_left);
    assign fanout_over = (pending_left == '0) && (groups_left == '0);

    assign count_next = slot_count[slot] + count_t'(sent_here) - count_t'(rsp_hit[slot]) -
        count_t'(dat_hit[slot]);

    always_comb begin
      job_next         = slot_job[slot];
      job_next.pending = pending_left;
      if (accept_here) begin
        job_next = job_new;
      end else if ((pending_left == '0) && (groups_left != '0)) begin
        job_next.group = next_group;
        job_next.pending = group_live(next_group, csr_offline_mask, slot_job[slot].skip_requester,
                                      slot_job[slot].req_id);
        job_next.sharers[GROUPS-1:0] = groups_left & ~(GROUPS'(1) << next_group);
      end
    end

    always_comb begin
      merge_next = slot_merge[slot];
      if (accept_here) begin
        merge_next = '{any_fwded: 1'b0, any_data: 1'b0, any_dirty: 1'b0, owner_final: ST_I};
      end else begin
        if (rsp_hit[slot]) begin
          if (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED) begin
            merge_next.any_fwded = 1'b1;
          end
          if (slot_job[slot].owner_job) begin
            merge_next.owner_final = rsp_in_flit.resp;
          end
        end
        if (dat_hit[slot]) begin
          merge_next.any_data = 1'b1;
          if (dat_trk_evt.fwded) begin
            merge_next.any_fwded = 1'b1;
          end
          if (dat_trk_evt.pass_dirty) begin
            merge_next.any_dirty = 1'b1;
          end
          if (slot_job[slot].owner_job) begin
            merge_next.owner_final = dat_trk_evt.resp;
          end
        end
      end
    end

    always_comb begin
      slot_next[slot] = slot_state[slot];
      unique case (slot_state[slot])
        SLOT_FREE: begin
          if (accept_here) begin
            slot_next[slot] = job_has_target ? SLOT_FANOUT : SLOT_DONE;
          end
        end
        SLOT_FANOUT: begin
          if (fanout_over) begin
            slot_next[slot] = (count_next == '0) ? SLOT_DONE : SLOT_WAIT;
          end
        end
        SLOT_WAIT: begin
          if (count_next == '0) begin
            slot_next[slot] = SLOT_DONE;
          end
        end
        SLOT_DONE: begin
          if (done_here) begin
            slot_next[slot] = SLOT_FREE;
          end
        end
        default: slot_next[slot] = SLOT_FREE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state[slot] <= SLOT_FREE;
        slot_count[slot] <= '0;
        slot_merge[slot] <= '0;
      end else begin
        slot_state[slot] <= slot_next[slot];
        slot_count[slot] <= accept_here ? '0 : count_next;
        slot_merge[slot] <= merge_next;
      end
    end

    // Context moves only while the fan-out runs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_job[slot] <= '0;
      end else if (accept_here || (slot_state[slot] == SLOT_FANOUT)) begin
        slot_job[slot] <= job_next;
      end
    end

    assign slot_free_next[slot] = (slot_next[slot] == SLOT_FREE);
  end

  // ==========================================================================
  // Free slot count
  // ==========================================================================

  always_comb begin
    free_jobs_next = '0;
    for (int slot = 0; slot < NUM_SNP_JOBS; slot++) begin
      free_jobs_next = free_jobs_next + SlotCountWidth'(slot_free_next[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_jobs <= '0;
    end else begin
      free_jobs <= free_jobs_next;
    end
  end

  // ==========================================================================
  // Stash offers
  // ==========================================================================

  // An offer is open once its flit has left SNP out
  assign offer_sent = snp_out_valid && snp_out_ready && out_is_offer;

  mhn_snp_offer u_offer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_snp_offer_valid  (trk_snp_offer_valid),
      .trk_snp_offer        (trk_snp_offer),
      .snp_trk_offer_ready  (snp_trk_offer_ready),
      .offer_valid          (offer_valid),
      .offer_held           (offer_held),
      .offer_load           (offer_load),
      .offer_send           (offer_send),
      .offer_sent           (offer_sent),
      .offer_sent_trk       (trk_idx_t'(snp_out_flit.txn_id)),
      .csr_stash_en         (csr_stash_en),
      .csr_offline_mask     (csr_offline_mask),
      .rsp_in_valid         (rsp_in_valid),
      .rsp_in_flit          (rsp_in_flit),
      .offer_open           (offer_open),
      .rsp_offer_open       (rsp_offer_open),
      .answer_unexp         (answer_unexp),
      .snp_trk_answer_valid (snp_trk_answer_valid),
      .snp_trk_answer       (snp_trk_answer),
      .snp_csr_stash_offer  (snp_csr_stash_offer),
      .snp_csr_stash_accept (snp_csr_stash_accept),
      .snp_csr_stash_decline(snp_csr_stash_decline)
  );

  // ==========================================================================
  // Completions, one a cycle from the slots that are done
  // ==========================================================================

  assign done_fire = done_any;

  mhn_rr_arb #(
      .N(NUM_SNP_JOBS)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_done),
      .advance    (done_fire),
      .grant_valid(done_any),
      .grant      (done_grant),
      .grant_index(done_slot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_done_valid <= 1'b0;
    end else begin
      snp_trk_done_valid <= done_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (done_fire) begin
      snp_trk_done.agent       <= slot_job[done_slot].agent;
      snp_trk_done.any_fwded   <= slot_merge[done_slot].any_fwded;
      snp_trk_done.any_data    <= slot_merge[done_slot].any_data;
      snp_trk_done.any_dirty   <= slot_merge[done_slot].any_dirty;
      snp_trk_done.owner_final <= slot_merge[done_slot].owner_final;
    end
  end

endmodule
