// ============================================================================
// mhn_trk.sv : Transaction trackers of the slice
// ============================================================================

module mhn_trk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // Intake
    input  req_trk_alloc_t               req_trk_alloc,
    output logic           [NUM_TRK-1:0] trk_req_free,
    input  logic                         req_trk_rsp_valid,
    input  req_rsp_t                     req_trk_rsp,
    output logic                         trk_req_rsp_ready,

    // RSP out
    output logic      rsp_out_valid,
    input  logic      rsp_out_ready,
    output rsp_flit_t rsp_out_flit,

    // RSP in
    input  logic      rsp_in_valid,
    output logic      rsp_in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The target, state and error of a CompAck carry nothing the trackers use
    input  rsp_flit_t rsp_in_flit,
    // verilator lint_on UNUSEDSIGNAL

    // Directory
    output logic         trk_dir_req_valid,
    output trk_dir_req_t trk_dir_req,
    input  logic         dir_trk_req_ready,
    output logic         trk_dir_kill,
    input  logic         dir_trk_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Hit or miss matters only to the directory
    input  dir_trk_rsp_t dir_trk_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output trk_lock_t    trk_dir_lock       [NUM_LOCK],
    input  logic         dir_trk_lost_valid,
    input  dir_ecc_log_t dir_trk_lost,
    input  logic         dir_trk_purge_valid,
    input  set_idx_t     dir_trk_purge_set,
    input  core_id_t     dir_trk_purge_core,

    // Back-invalidation
    input  logic                           dir_binv_start_valid,
    input  dir_binv_start_t                dir_binv_start,
    output logic            [NUM_BINV-1:0] binv_dir_busy,
    output binv_pin_t                      binv_dir_pin        [NUM_BINV],

    // Snoop engine
    output logic                        trk_snp_job_valid,
    output trk_snp_job_t                trk_snp_job,
    input  logic                        snp_trk_job_ready,
    input  logic          [SNP_JOB_W:0] snp_trk_free_jobs,
    input  logic                        snp_trk_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Dirty snoop data is known from its buffer event, and the owner state is unused
    input  snp_trk_done_t               snp_trk_done,
    // verilator lint_on UNUSEDSIGNAL

    // Stash offers
    input  logic                           csr_stash_en,
    input  logic           [NUM_CORES-1:0] csr_offline_mask,
    output logic                           trk_snp_offer_valid,
    output trk_snp_offer_t                 trk_snp_offer,
    input  logic                           snp_trk_offer_ready,
    input  logic                           snp_trk_answer_valid,
    input  snp_trk_answer_t                snp_trk_answer,

    // Data buffer
    output logic                         trk_dat_alloc_valid,
    output agent_t                       trk_dat_alloc_agent,
    output buf_kind_t                    trk_dat_alloc_kind,
    input  logic                         dat_trk_alloc_ready,
    input  logic          [DATBUF_W-1:0] dat_trk_alloc_line,
    output logic                         trk_dat_send_valid,
    output trk_dat_send_t                trk_dat_send,
    input  logic                         dat_trk_send_ready,
    output logic                         trk_dat_free_valid,
    output logic          [DATBUF_W-1:0] trk_dat_free_line,
    input  logic                         dat_trk_evt_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Forwarding is taken from the merged snoop result instead
    input  dat_trk_evt_t                 dat_trk_evt,
    // verilator lint_on UNUSEDSIGNAL
    input  trk_idx_t                     dat_trk_rid,
    input  logic                         dat_trk_rlast,
    output trk_dat_rhdr_t                trk_dat_rhdr,
    output dbid_t                        trk_dat_rdbid,
    input  logic                         dat_trk_rbeat_valid,
    output logic                         trk_dat_amo_valid,
    output trk_dat_amo_t                 trk_dat_amo,
    input  logic                         dat_trk_amo_ready,
    input  logic                         dat_trk_amo_done_valid,
    input  trk_idx_t                     dat_trk_amo_done_trk,

    // Memory master
    output logic        trk_axi_ar_valid,
    output trk_axi_ar_t trk_axi_ar,
    input  logic        axi_trk_ar_ready,
    output logic        trk_axi_aw_valid,
    output trk_axi_aw_t trk_axi_aw,
    input  logic        axi_trk_aw_ready,
    input  logic        axi_trk_b_valid,
    input  axi_trk_b_t  axi_trk_b,

    // Registers
    output logic                 trk_csr_unexp_valid,
    output unexp_log_t           trk_csr_unexp,
    output logic       [TRK_W:0] trk_csr_active
);

  // ==========================================================================
  // Per-tracker nets
  // ==========================================================================

  // Events decoded to trackers
  logic           [ NUM_TRK-1:0] alloc_here;
  logic           [ NUM_TRK-1:0] dir_rsp_here;
  logic           [ NUM_TRK-1:0] snp_done_here;
  logic           [ NUM_TRK-1:0] dat_evt_here;
  logic           [ NUM_TRK-1:0] bresp_here;
  logic           [ NUM_TRK-1:0] comp_ack_here;
  logic           [ NUM_TRK-1:0] job_head_here;
  logic           [ NUM_TRK-1:0] job_sent_here;
  logic           [ NUM_TRK-1:0] lookup_accepted;
  logic           [ NUM_TRK-1:0] buf_granted;
  logic           [ NUM_TRK-1:0] ar_accepted;
  logic           [ NUM_TRK-1:0] aw_accepted;
  logic           [ NUM_TRK-1:0] send_accepted;
  logic           [ NUM_TRK-1:0] free_sent;
  logic           [ NUM_TRK-1:0] rsp_sent;
  logic           [ NUM_TRK-1:0] amo_accepted;
  logic           [ NUM_TRK-1:0] amo_done_here;

  // Tracker state and requests
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker
  trk_phase_e                    entry_phase           [ NUM_TRK];
  // verilator lint_on UNUSEDSIGNAL
  logic           [ NUM_TRK-1:0] entry_idle;
  logic           [ NUM_TRK-1:0] entry_release;
  logic           [ NUM_TRK-1:0] entry_lookup_new;
  logic           [ NUM_TRK-1:0] entry_lookup_prio;
  logic           [ NUM_TRK-1:0] entry_expects_ack;
  logic           [ NUM_TRK-1:0] entry_lock_dropped;
  logic           [ NUM_TRK-1:0] entry_buf_want;
  logic           [ NUM_TRK-1:0] entry_ar_want;
  logic           [ NUM_TRK-1:0] entry_aw_want;
  logic           [ NUM_TRK-1:0] entry_send_want;
  logic           [ NUM_TRK-1:0] entry_free_want;
  buf_kind_t                     entry_buf_kind        [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_amo_want;
  logic           [ NUM_TRK-1:0] entry_amo_partial;
  logic           [ NUM_TRK-1:0] entry_rsp_want;
  rsp_op_e                       entry_rsp_opcode      [ NUM_TRK];
  resp_err_e                     entry_rsp_err         [ NUM_TRK];

  // Tracker fields
  req_op_e                       entry_opcode          [ NUM_TRK];
  node_id_t                      entry_src_id          [ NUM_TRK];
  txn_id_t                       entry_txn_id          [ NUM_TRK];
  cstate_e                       entry_grant           [ NUM_TRK];
  resp_err_e                     entry_data_err        [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_buf_held;
  logic           [DATBUF_W-1:0] entry_buf_line        [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_operand_line    [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_send_line       [ NUM_TRK];
  logic           [DATBUF_W-1:0] entry_free_line       [ NUM_TRK];
  trk_amo_t                      entry_amo             [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_owner_data;
  logic           [ NUM_TRK-1:0] entry_to_buffer;
  logic           [ NUM_TRK-1:0] entry_want_bresp;
  loc_t                          entry_loc             [ NUM_TRK];
  dir_op_e                       entry_dir_op          [ NUM_TRK];
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker
  trk_reinstall_e                entry_reinstall       [ NUM_TRK];
  // verilator lint_on UNUSEDSIGNAL
  state_t                        entry_state           [ NUM_TRK];

  // Hazard chains
  logic                          haz_trk_chained;
  logic           [ NUM_TRK-1:0] haz_trk_woken;
  line_t                         haz_trk_line          [ NUM_TRK];
  line_t                         haz_binv_line         [NUM_BINV];
  logic           [ NUM_TRK-1:0] haz_trk_tail;
  trk_idx_t                      haz_trk_next          [ NUM_TRK];

  // CompAck table
  logic                          reinstall_valid;
  ack_idx_t                      reinstall_entry;
  line_t                         reinstall_line;
  state_t                        reinstall_state;
  logic                          reinstall_ready;
  line_t                         ack_haz_line          [ NUM_ACK];
  logic           [ NUM_ACK-1:0] ack_haz_tail;
  logic           [ NUM_TRK-1:0] ack_haz_woken;
  logic                          haz_ack_append_valid;
  ack_idx_t                      haz_ack_append_entry;
  trk_idx_t                      haz_ack_append_trk;
  logic           [ NUM_TRK-1:0] entry_handover_ready;
  logic           [ NUM_TRK-1:0] entry_stream_ready;
  logic           [ NUM_TRK-1:0] entry_reinstall_owed;
  logic           [ NUM_TRK-1:0] stream_claim_here;
  logic           [ NUM_TRK-1:0] handover_here;
  ack_idx_t                      handover_entry;

  // Shared events
  logic                          alloc_lookup_accepted;
  logic                          dir_cleared;
  logic                          ack_lock_dropped;
  logic                          wake_q;
  logic           [NUM_BINV-1:0] cleared_q;
  logic           [NUM_BINV-1:0] cleared_recent;
  trk_flow_t                     dir_flow;
  trk_flow_var_e                 dir_flow_var;
  logic                          dir_done;
  logic                          dir_has_snoop;
  logic                          fast_ar_accepted;

  // Stash offers
  req_op_e                       entry_lookup_opcode   [ NUM_TRK];
  node_id_t                      entry_lookup_src_id   [ NUM_TRK];
  core_id_t                      entry_stash_tgt       [ NUM_TRK];
  logic           [ NUM_TRK-1:0] entry_offer_want;
  logic           [ NUM_TRK-1:0] offer_taken;
  logic           [ NUM_TRK-1:0] answer_here;
  logic                          lookup_plain;

  // ==========================================================================
  // Hazard chains
  // ==========================================================================

  mhn_haz u_haz (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_haz_arrive_valid  (req_trk_alloc.valid),
      .trk_haz_arrive_trk    (req_trk_alloc.trk),
      .trk_haz_arrive_line   (req_trk_alloc.line),
      .haz_trk_chained       (haz_trk_chained),
      .binv_haz_start_valid  (dir_binv_start_valid),
      .binv_haz_start_slot   (dir_binv_start.slot),
      .binv_haz_start_line   (dir_binv_start.line),
      .binv_haz_clear_valid  (dir_cleared),
      .binv_haz_clear_slot   (dir_trk_rsp.slot),
      .trk_haz_release       (entry_release),
      .haz_trk_woken         (haz_trk_woken),
      .trk_haz_handover      (handover_here),
      .trk_haz_handover_entry(handover_entry),
      .haz_trk_tail          (haz_trk_tail),
      .haz_trk_next          (haz_trk_next),
      .ack_haz_line          (ack_haz_line),
      .ack_haz_tail          (ack_haz_tail),
      .ack_haz_woken         (ack_haz_woken),
      .haz_ack_append_valid  (haz_ack_append_valid),
      .haz_ack_append_entry  (haz_ack_append_entry),
      .haz_ack_append_trk    (haz_ack_append_trk),
      .haz_trk_line          (haz_trk_line),
      .haz_binv_line         (haz_binv_line)
  );

  // ==========================================================================
  // Wake events of parked and waiting trackers
  // ==========================================================================

  logic ack_lock_moved;

  mhn_trk_wake u_wake (
      .clk               (clk),
      .rst_n             (rst_n),
      .dir_rsp_valid     (dir_trk_rsp_valid),
      .dir_rsp_result    (dir_trk_rsp.result),
      .dir_rsp_hit       (dir_trk_rsp.hit),
      .dir_rsp_loc_valid (dir_trk_rsp.loc.valid),
      .dir_rsp_vic_hit   (dir_trk_rsp.vic_hit),
      .dir_rsp_slot      (dir_trk_rsp.slot),
      .dir_done          (dir_done),
      .entry_lock_dropped(entry_lock_dropped),
      .ack_lock_dropped  (ack_lock_dropped),
      .ack_lock_moved    (ack_lock_moved),
      .dir_cleared       (dir_cleared),
      .wake_q            (wake_q),
      .cleared_q         (cleared_q),
      .cleared_recent    (cleared_recent)
  );

  // ==========================================================================
  // Directory lookups
  // ==========================================================================

  logic         [SNP_JOB_W:0] jobs_held;
  logic         [   BINV_W:0] binv_jobs_held;
  logic                       binv_clear_valid;
  trk_dir_req_t               binv_clear_req;
  logic                       binv_clear_ready;

  mhn_trk_lookup u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (req_trk_alloc.valid),
      .alloc_trk            (req_trk_alloc.trk),
      .alloc_opcode         (req_trk_alloc.opcode),
      .alloc_src_id         (req_trk_alloc.src_id),
      .alloc_stash_tgt      (req_stash_tgt(req_trk_alloc.size, req_trk_alloc.amo_op)),
      .alloc_line           (req_trk_alloc.line),
      .haz_trk_chained      (haz_trk_chained),
      .alloc_lookup_accepted(alloc_lookup_accepted),
      .entry_lookup_new     (entry_lookup_new),
      .entry_lookup_prio    (entry_lookup_prio),
      .entry_opcode         (entry_lookup_opcode),
      .entry_src_id         (entry_lookup_src_id),
      .entry_stash_tgt      (entry_stash_tgt),
      .haz_trk_line         (haz_trk_line),
      .entry_dir_op         (entry_dir_op),
      .entry_state          (entry_state),
      .entry_lookup_accepted(lookup_accepted),
      .csr_stash_en         (csr_stash_en),
      .csr_offline_mask     (csr_offline_mask),
      .lookup_plain         (lookup_plain),
      .ack_reinstall_valid  (reinstall_valid),
      .ack_reinstall_entry  (reinstall_entry),
      .ack_reinstall_line   (reinstall_line),
      .ack_reinstall_state  (reinstall_state),
      .ack_reinstall_ready  (reinstall_ready),
      .clear_valid          (binv_clear_valid),
      .clear_req            (binv_clear_req),
      .clear_ready          (binv_clear_ready),
      .snp_trk_free_jobs    (snp_trk_free_jobs),
      .jobs_held            (jobs_held),
      .binv_jobs_held       (binv_jobs_held),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp_result   (dir_trk_rsp.result)
  );

  assign dir_flow      = trk_flow_keep(dir_trk_rsp.flow);
  assign dir_flow_var  = trk_flow_pack(dir_flow);
  assign dir_done      = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE);
  assign dir_has_snoop = (dir_trk_rsp.flow.snp_tgt != TGT_NONE);

  // Way locks of the trackers
  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_lock
    assign trk_dir_lock[index].loc = entry_loc[index];
    assign trk_dir_lock[index].set = line_set(haz_trk_line[index]);
  end

  // ==========================================================================
  // CompAck entries
  // ==========================================================================

  logic                 ack_in;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker and monitor
  logic                 handover_valid;
  trk_idx_t             handover_trk;
  logic       [ACK_W:0] ack_active;
  // verilator lint_on UNUSEDSIGNAL
  dbid_t                entry_rsp_dbid  [NUM_TRK];
  dbid_t                entry_send_dbid [NUM_TRK];
  trk_lock_t            ack_dir_lock    [NUM_ACK];
  logic                 ack_unexp_valid;
  unexp_log_t           ack_unexp;

  mhn_trk_handover u_handover (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dat_trk_rbeat_valid (dat_trk_rbeat_valid),
      .dat_trk_rlast       (dat_trk_rlast),
      .dat_trk_rid         (dat_trk_rid),
      .rsp_sent            (rsp_sent),
      .send_accepted       (send_accepted),
      .entry_handover_ready(entry_handover_ready),
      .entry_stream_ready  (entry_stream_ready),
      .haz_trk_line        (haz_trk_line),
      .entry_loc           (entry_loc),
      .entry_state         (entry_state),
      .entry_src_id        (entry_src_id),
      .haz_trk_tail        (haz_trk_tail),
      .haz_trk_next        (haz_trk_next),
      .entry_reinstall_owed(entry_reinstall_owed),
      .handover_valid      (handover_valid),
      .handover_trk        (handover_trk),
      .handover_entry      (handover_entry),
      .handover_here       (handover_here),
      .stream_claim_here   (stream_claim_here),
      .entry_rsp_dbid      (entry_rsp_dbid),
      .entry_send_dbid     (entry_send_dbid),
      .trk_dat_rdbid       (trk_dat_rdbid),
      .haz_ack_append_valid(haz_ack_append_valid),
      .haz_ack_append_entry(haz_ack_append_entry),
      .haz_ack_append_trk  (haz_ack_append_trk),
      .ack_haz_woken       (ack_haz_woken),
      .ack_haz_line        (ack_haz_line),
      .ack_haz_tail        (ack_haz_tail),
      .ack_in              (ack_in),
      .ack_in_dbid         (rsp_in_flit.dbid),
      .ack_in_src_id       (rsp_in_flit.src_id),
      .ack_in_txn_id       (rsp_in_flit.txn_id),
      .ack_lock_dropped    (ack_lock_dropped),
      .ack_lock_moved      (ack_lock_moved),
      .ack_dir_lock        (ack_dir_lock),
      .dir_trk_lost_valid  (dir_trk_lost_valid),
      .dir_trk_lost        (dir_trk_lost),
      .reinstall_valid     (reinstall_valid),
      .reinstall_entry     (reinstall_entry),
      .reinstall_line      (reinstall_line),
      .reinstall_state     (reinstall_state),
      .reinstall_ready     (reinstall_ready),
      .dir_trk_rsp_valid   (dir_trk_rsp_valid),
      .dir_trk_rsp         (dir_trk_rsp),
      .wake_event          (wake_q),
      .purge_valid         (dir_trk_purge_valid),
      .purge_set           (dir_trk_purge_set),
      .purge_core          (dir_trk_purge_core),
      .cleared_event       (cleared_q),
      .cleared_recent      (cleared_recent),
      .ack_unexp_valid     (ack_unexp_valid),
      .ack_unexp           (ack_unexp),
      .ack_active          (ack_active)
  );

  for (genvar index = 0; index < NUM_ACK; index++) begin : gen_ack_lock
    assign trk_dir_lock[NUM_TRK+index] = ack_dir_lock[index];
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================

  // A CLEARED response goes to a tracker only when it names an owner
  always_comb begin
    alloc_here = '0;
    dir_rsp_here = '0;
    snp_done_here = '0;
    dat_evt_here = '0;
    bresp_here = '0;
    amo_done_here = '0;
    alloc_here[req_trk_alloc.trk] = req_trk_alloc.valid;
    amo_done_here[dat_trk_amo_done_trk] = dat_trk_amo_done_valid;
    dir_rsp_here[dir_trk_rsp.trk] = dir_trk_rsp_valid && !dir_trk_rsp.client_ack &&
        (!dir_cleared || dir_trk_rsp.owner_valid);
    snp_done_here[agent_trk(snp_trk_done.agent)] = snp_trk_done_valid &&
        !agent_is_binv(snp_trk_done.agent);
    dat_evt_here[agent_trk(dat_trk_evt.agent)] = dat_trk_evt_valid &&
        !agent_is_binv(dat_trk_evt.agent);
    bresp_here[agent_trk(axi_trk_b.agent)] = axi_trk_b_valid && !agent_is_binv(axi_trk_b.agent);
  end

  // ==========================================================================
  // Trackers
  // ==========================================================================

  trk_amo_t alloc_amo;
  logic     amo_partial_any;

  assign alloc_amo.offset = req_trk_alloc.offset;
  assign alloc_amo.size   = req_trk_alloc.size;
  assign alloc_amo.amo_op = req_trk_alloc.amo_op;
  assign amo_partial_any  = |entry_amo_partial;

  for (genvar index = 0; index < NUM_TRK; index++) begin : gen_entry
    mhn_trk_entry u_entry (
        .clk                  (clk),
        .rst_n                (rst_n),
        .alloc_valid          (alloc_here[index]),
        .alloc_opcode         (req_trk_alloc.opcode),
        .alloc_src_id         (req_trk_alloc.src_id),
        .alloc_txn_id         (req_trk_alloc.txn_id),
        .alloc_amo            (alloc_amo),
        .alloc_chained        (haz_trk_chained),
        .alloc_lookup_accepted(alloc_lookup_accepted),
        .haz_woken            (haz_trk_woken[index]),
        .wake_event           (wake_q),
        .cleared_event        (cleared_q),
        .cleared_recent       (cleared_recent),
        .lookup_accepted      (lookup_accepted[index]),
        .lookup_plain         (lookup_plain),
        .dir_rsp_valid        (dir_rsp_here[index]),
        .dir_result           (dir_trk_rsp.result),
        .dir_loc              (dir_trk_rsp.loc),
        .dir_flow             (dir_flow),
        .dir_flow_var         (dir_flow_var),
        .dir_has_snoop        (dir_has_snoop),
        .dir_binv_owner       (dir_trk_rsp.binv_owner),
        .dir_slot             (dir_trk_rsp.slot),
        .dir_next             (dir_trk_rsp.flow.next),
        .lost_valid           (dir_trk_lost_valid),
        .lost                 (dir_trk_lost),
        .own_set              (line_set(haz_trk_line[index])),
        .fast_ar_accepted     (fast_ar_accepted),
        .purge_valid          (dir_trk_purge_valid),
        .purge_set            (dir_trk_purge_set),
        .purge_core           (dir_trk_purge_core),
        .job_at_head          (job_head_here[index]),
        .job_sent             (job_sent_here[index]),
        .snp_done_valid       (snp_done_here[index]),
        .snp_any_fwded        (snp_trk_done.any_fwded),
        .snp_any_data         (snp_trk_done.any_data),
        .buf_granted          (buf_granted[index]),
        .buf_grant_line       (dat_trk_alloc_line),
        .dat_evt_valid        (dat_evt_here[index]),
        .dat_evt_kind         (dat_trk_evt.kind),
        .dat_evt_resp         (dat_trk_evt.resp),
        .dat_evt_pass_dirty   (dat_trk_evt.pass_dirty),
        .dat_evt_err          (dat_trk_evt.err),
        .ar_accepted          (ar_accepted[index]),
        .aw_accepted          (aw_accepted[index]),
        .send_accepted        (send_accepted[index]),
        .free_sent            (free_sent[index]),
        .bresp_valid          (bresp_here[index]),
        .bresp_err            (axi_trk_b.err),
        .amo_partial_any      (amo_partial_any),
        .amo_accepted         (amo_accepted[index]),
        .amo_finished         (amo_done_here[index]),
        .rsp_sent             (rsp_sent[index]),
        .comp_ack             (comp_ack_here[index]),
        .handed_over          (handover_here[index]),
        .stream_claimed       (stream_claim_here[index]),
        .offer_taken          (offer_taken[index]),
        .answer_valid         (answer_here[index]),
        .answer_accept        (snp_trk_answer.accept),
        .answer_txn           (snp_trk_answer.txn),
        .offer_want           (entry_offer_want[index]),
        .phase                (entry_phase[index]),
        .idle                 (entry_idle[index]),
        .release_now          (entry_release[index]),
        .lookup_new           (entry_lookup_new[index]),
        .lookup_prio          (entry_lookup_prio[index]),
        .dir_op               (entry_dir_op[index]),
        .reinstall            (entry_reinstall[index]),
        .state                (entry_state[index]),
        .expects_ack          (entry_expects_ack[index]),
        .lock_dropped         (entry_lock_dropped[index]),
        .handover_ready       (entry_handover_ready[index]),
        .stream_ready         (entry_stream_ready[index]),
        .reinstall_owed       (entry_reinstall_owed[index]),
        .buf_want             (entry_buf_want[index]),
        .ar_want              (entry_ar_want[index]),
        .aw_want              (entry_aw_want[index]),
        .send_want            (entry_send_want[index]),
        .free_want            (entry_free_want[index]),
        .buf_kind             (entry_buf_kind[index]),
        .amo_want             (entry_amo_want[index]),
        .amo_partial          (entry_amo_partial[index]),
        .rsp_want             (entry_rsp_want[index]),
        .rsp_opcode           (entry_rsp_opcode[index]),
        .rsp_err              (entry_rsp_err[index]),
        .opcode               (entry_opcode[index]),
        .src_id               (entry_src_id[index]),
        .txn_id               (entry_txn_id[index]),
        .grant                (entry_grant[index]),
        .data_err             (entry_data_err[index]),
        .buf_held             (entry_buf_held[index]),
        .buf_line             (entry_buf_line[index]),
        .operand_line         (entry_operand_line[index]),
        .send_line            (entry_send_line[index]),
        .free_line            (entry_free_line[index]),
        .amo                  (entry_amo[index]),
        .owner_data           (entry_owner_data[index]),
        .to_buffer            (entry_to_buffer[index]),
        .want_bresp           (entry_want_bresp[index]),
        .loc                  (entry_loc[index]),
        .lookup_opcode        (entry_lookup_opcode[index]),
        .lookup_src_id        (entry_lookup_src_id[index]),
        .stash_tgt            (entry_stash_tgt[index])
    );
  end

  // ==========================================================================
  // Channels to the other units
  // ==========================================================================

  mhn_trk_port u_port (
      .clk                  (clk),
      .rst_n                (rst_n),
      .strap_node_id        (strap_node_id),
      .entry_idle           (entry_idle),
      .entry_buf_want       (entry_buf_want),
      .entry_send_want      (entry_send_want),
      .entry_free_want      (entry_free_want),
      .entry_ar_want        (entry_ar_want),
      .entry_aw_want        (entry_aw_want),
      .entry_buf_kind       (entry_buf_kind),
      .entry_amo_want       (entry_amo_want),
      .entry_rsp_want       (entry_rsp_want),
      .entry_offer_want     (entry_offer_want),
      .entry_expects_ack    (entry_expects_ack),
      .entry_rsp_opcode     (entry_rsp_opcode),
      .entry_rsp_err        (entry_rsp_err),
      .entry_rsp_dbid       (entry_rsp_dbid),
      .entry_send_dbid      (entry_send_dbid),
      .entry_opcode         (entry_opcode),
      .entry_src_id         (entry_src_id),
      .entry_txn_id         (entry_txn_id),
      .entry_grant          (entry_grant),
      .entry_data_err       (entry_data_err),
      .entry_buf_held       (entry_buf_held),
      .entry_buf_line       (entry_buf_line),
      .entry_operand_line   (entry_operand_line),
      .entry_send_line      (entry_send_line),
      .entry_free_line      (entry_free_line),
      .entry_amo            (entry_amo),
      .entry_owner_data     (entry_owner_data),
      .entry_to_buffer      (entry_to_buffer),
      .entry_want_bresp     (entry_want_bresp),
      .entry_stash_tgt      (entry_stash_tgt),
      .haz_trk_line         (haz_trk_line),
      .job_head_here        (job_head_here),
      .job_sent_here        (job_sent_here),
      .buf_granted          (buf_granted),
      .send_accepted        (send_accepted),
      .free_sent            (free_sent),
      .ar_accepted          (ar_accepted),
      .aw_accepted          (aw_accepted),
      .fast_ar_accepted     (fast_ar_accepted),
      .amo_accepted         (amo_accepted),
      .rsp_sent             (rsp_sent),
      .offer_taken          (offer_taken),
      .answer_here          (answer_here),
      .comp_ack_here        (comp_ack_here),
      .dir_done             (dir_done),
      .dir_cleared          (dir_cleared),
      .dir_has_snoop        (dir_has_snoop),
      .dir_flow             (dir_flow),
      .dir_trk_rsp          (dir_trk_rsp),
      .jobs_held            (jobs_held),
      .binv_jobs_held       (binv_jobs_held),
      .binv_clear_valid     (binv_clear_valid),
      .binv_clear_req       (binv_clear_req),
      .binv_clear_ready     (binv_clear_ready),
      .dir_binv_start_valid (dir_binv_start_valid),
      .dir_binv_start       (dir_binv_start),
      .binv_dir_busy        (binv_dir_busy),
      .binv_dir_pin         (binv_dir_pin),
      .haz_binv_line        (haz_binv_line),
      .trk_req_free         (trk_req_free),
      .req_trk_rsp_valid    (req_trk_rsp_valid),
      .req_trk_rsp          (req_trk_rsp),
      .trk_req_rsp_ready    (trk_req_rsp_ready),
      .rsp_out_valid        (rsp_out_valid),
      .rsp_out_ready        (rsp_out_ready),
      .rsp_out_flit         (rsp_out_flit),
      .rsp_in_valid         (rsp_in_valid),
      .rsp_in_ready         (rsp_in_ready),
      .rsp_in_flit          (rsp_in_flit),
      .ack_in               (ack_in),
      .ack_unexp_valid      (ack_unexp_valid),
      .ack_unexp            (ack_unexp),
      .trk_snp_job_valid    (trk_snp_job_valid),
      .trk_snp_job          (trk_snp_job),
      .snp_trk_job_ready    (snp_trk_job_ready),
      .snp_trk_done_valid   (snp_trk_done_valid),
      .snp_trk_done         (snp_trk_done),
      .snp_trk_answer       (snp_trk_answer),
      .trk_snp_offer_valid  (trk_snp_offer_valid),
      .trk_snp_offer        (trk_snp_offer),
      .snp_trk_offer_ready  (snp_trk_offer_ready),
      .snp_trk_answer_valid (snp_trk_answer_valid),
      .trk_dat_alloc_valid  (trk_dat_alloc_valid),
      .trk_dat_alloc_agent  (trk_dat_alloc_agent),
      .trk_dat_alloc_kind   (trk_dat_alloc_kind),
      .dat_trk_alloc_ready  (dat_trk_alloc_ready),
      .dat_trk_alloc_line   (dat_trk_alloc_line),
      .trk_dat_send_valid   (trk_dat_send_valid),
      .trk_dat_send         (trk_dat_send),
      .dat_trk_send_ready   (dat_trk_send_ready),
      .trk_dat_free_valid   (trk_dat_free_valid),
      .trk_dat_free_line    (trk_dat_free_line),
      .dat_trk_evt_valid    (dat_trk_evt_valid),
      .dat_trk_evt          (dat_trk_evt),
      .dat_trk_rid          (dat_trk_rid),
      .trk_dat_rhdr         (trk_dat_rhdr),
      .trk_dat_amo_valid    (trk_dat_amo_valid),
      .trk_dat_amo          (trk_dat_amo),
      .dat_trk_amo_ready    (dat_trk_amo_ready),
      .trk_axi_ar_valid     (trk_axi_ar_valid),
      .trk_axi_ar           (trk_axi_ar),
      .axi_trk_ar_ready     (axi_trk_ar_ready),
      .trk_axi_aw_valid     (trk_axi_aw_valid),
      .trk_axi_aw           (trk_axi_aw),
      .axi_trk_aw_ready     (axi_trk_aw_ready),
      .trk_csr_unexp_valid  (trk_csr_unexp_valid),
      .trk_csr_unexp        (trk_csr_unexp),
      .trk_csr_active       (trk_csr_active)
  );

endmodule
