// ============================================================================
// mhn_trk_mem.sv : Buffer, read and write arbiters of the trackers
// ============================================================================

module mhn_trk_mem
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker requests and fields
    input logic      [ NUM_TRK-1:0] job_head_here,
    input logic      [ NUM_TRK-1:0] entry_buf_want,
    input logic      [ NUM_TRK-1:0] entry_send_want,
    input logic      [ NUM_TRK-1:0] entry_free_want,
    input logic      [ NUM_TRK-1:0] entry_ar_want,
    input logic      [ NUM_TRK-1:0] entry_aw_want,
    input logic      [DATBUF_W-1:0] entry_buf_line    [NUM_TRK],
    input buf_kind_t                entry_buf_kind    [NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_send_line   [NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_free_line   [NUM_TRK],
    input logic      [ NUM_TRK-1:0] entry_amo_want,
    input req_op_e                  entry_opcode      [NUM_TRK],
    input trk_amo_t                 entry_amo         [NUM_TRK],
    input logic      [DATBUF_W-1:0] entry_operand_line[NUM_TRK],
    input dbid_t                    entry_send_dbid   [NUM_TRK],
    input node_id_t                 entry_src_id      [NUM_TRK],
    input txn_id_t                  entry_txn_id      [NUM_TRK],
    input cstate_e                  entry_grant       [NUM_TRK],
    input resp_err_e                entry_data_err    [NUM_TRK],
    input logic      [ NUM_TRK-1:0] entry_to_buffer,
    input logic      [ NUM_TRK-1:0] entry_want_bresp,
    input line_t                    haz_trk_line      [NUM_TRK],

    // Grants to trackers
    output logic [NUM_TRK-1:0] buf_granted,
    output logic [NUM_TRK-1:0] send_accepted,
    output logic [NUM_TRK-1:0] free_sent,
    output logic [NUM_TRK-1:0] ar_accepted,
    output logic [NUM_TRK-1:0] aw_accepted,
    output logic               fast_ar_accepted,
    output logic [NUM_TRK-1:0] amo_accepted,

    // Directory decision in D3
    input logic      dir_done,
    input trk_flow_t dir_flow,
    input trk_idx_t  dir_trk,

    // Back-invalidation slots
    input  logic                       binv_buf_valid,
    input  agent_t                     binv_buf_agent,
    output logic                       binv_buf_ready,
    input  logic                       binv_free_valid,
    input  logic        [DATBUF_W-1:0] binv_free_line,
    output logic                       binv_free_ready,
    input  logic                       binv_aw_valid,
    input  trk_axi_aw_t                binv_aw,
    output logic                       binv_aw_ready,

    // Data buffer
    output logic                         trk_dat_alloc_valid,
    output agent_t                       trk_dat_alloc_agent,
    output buf_kind_t                    trk_dat_alloc_kind,
    input  logic                         dat_trk_alloc_ready,
    output logic                         trk_dat_send_valid,
    output trk_dat_send_t                trk_dat_send,
    input  logic                         dat_trk_send_ready,
    output logic                         trk_dat_free_valid,
    output logic          [DATBUF_W-1:0] trk_dat_free_line,
    input  trk_idx_t                     dat_trk_rid,
    output trk_dat_rhdr_t                trk_dat_rhdr,
    output logic                         trk_dat_amo_valid,
    output trk_dat_amo_t                 trk_dat_amo,
    input  logic                         dat_trk_amo_ready,

    // Memory master
    output logic        trk_axi_ar_valid,
    output trk_axi_ar_t trk_axi_ar,
    input  logic        axi_trk_ar_ready,
    output logic        trk_axi_aw_valid,
    output trk_axi_aw_t trk_axi_aw,
    input  logic        axi_trk_aw_ready
);

  logic                   fast_ar_valid;

  // ==========================================================================
  // Buffer lines
  // ==========================================================================

  logic     [NUM_TRK-1:0] buf_request;
  logic                   buf_grant_valid;
  logic     [NUM_TRK-1:0] buf_grant;
  trk_idx_t               buf_grant_index;
  logic                   buf_fire;

  // The job at the queue head goes first, because other snoops wait behind it
  assign buf_request = (|(job_head_here & entry_buf_want)) ? (job_head_here & entry_buf_want) :
      entry_buf_want;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_buf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (buf_request),
      .advance    (buf_fire),
      .grant_valid(buf_grant_valid),
      .grant      (buf_grant),
      .grant_index(buf_grant_index)
  );

  // Slots come next after the job at the queue head
  logic head_wants_buf;
  logic take_binv_buf;

  assign head_wants_buf = |(job_head_here & entry_buf_want);
  assign take_binv_buf  = binv_buf_valid && !head_wants_buf;

  // A slot reserves a line only for the owner's answer to its SnpUnique
  localparam buf_kind_t SlotKind = '{write: 1'b0, snoop: 1'b1};

  assign trk_dat_alloc_valid = take_binv_buf || buf_grant_valid;
  assign trk_dat_alloc_agent = take_binv_buf ? binv_buf_agent : agent_of_trk(buf_grant_index);
  assign trk_dat_alloc_kind  = take_binv_buf ? SlotKind : entry_buf_kind[buf_grant_index];
  assign buf_fire            = !take_binv_buf && buf_grant_valid && dat_trk_alloc_ready;
  assign buf_granted         = buf_fire ? buf_grant : '0;
  assign binv_buf_ready      = take_binv_buf && dat_trk_alloc_ready;

  // ==========================================================================
  // CompData from a buffer line
  // ==========================================================================

  logic                   send_grant_valid;
  logic     [NUM_TRK-1:0] send_grant;
  trk_idx_t               send_grant_index;
  logic                   send_fire;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_send_want),
      .advance    (send_fire),
      .grant_valid(send_grant_valid),
      .grant      (send_grant),
      .grant_index(send_grant_index)
  );

  assign trk_dat_send_valid = send_grant_valid;
  assign send_fire          = send_grant_valid && dat_trk_send_ready;
  assign send_accepted      = send_fire ? send_grant : '0;

  always_comb begin
    trk_dat_send.line      = entry_send_line[send_grant_index];
    trk_dat_send.tgt_id    = entry_src_id[send_grant_index];
    trk_dat_send.txn_id    = entry_txn_id[send_grant_index];
    trk_dat_send.dbid      = entry_send_dbid[send_grant_index];
    trk_dat_send.resp      = entry_grant[send_grant_index];
    trk_dat_send.err       = entry_data_err[send_grant_index];
    trk_dat_send.free_line = 1'b1;
  end

  // ==========================================================================
  // Buffer lines given up unsent
  // ==========================================================================

  logic                   free_grant_valid;
  logic     [NUM_TRK-1:0] free_grant;
  trk_idx_t               free_grant_index;
  logic                   free_trk_fire;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_free_want),
      .advance    (free_trk_fire),
      .grant_valid(free_grant_valid),
      .grant      (free_grant),
      .grant_index(free_grant_index)
  );

  // A slot gives its line up first, which it does once per back-invalidation
  assign binv_free_ready    = binv_free_valid;
  assign free_trk_fire      = free_grant_valid && !binv_free_valid;
  assign trk_dat_free_valid = binv_free_valid || free_grant_valid;
  assign trk_dat_free_line  = binv_free_valid ? binv_free_line : entry_free_line[free_grant_index];
  assign free_sent          = free_trk_fire ? free_grant : '0;

  // R beat headers
  always_comb begin
    trk_dat_rhdr.to_buffer = entry_to_buffer[dat_trk_rid];
    trk_dat_rhdr.line      = entry_buf_line[dat_trk_rid];
    trk_dat_rhdr.tgt_id    = entry_src_id[dat_trk_rid];
    trk_dat_rhdr.txn_id    = entry_txn_id[dat_trk_rid];
    trk_dat_rhdr.resp      = entry_grant[dat_trk_rid];
  end

  // ==========================================================================
  // Atomic runs
  // ==========================================================================

  logic                   amo_grant_valid;
  logic                   amo_fire;
  logic     [NUM_TRK-1:0] amo_grant;
  trk_idx_t               amo_grant_index;
  trk_amo_t               amo_granted;

  // A run holds the data buffer's read and write ports for several cycles
  assign amo_fire = amo_grant_valid && dat_trk_amo_ready;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_amo_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_amo_want),
      .advance    (amo_fire),
      .grant_valid(amo_grant_valid),
      .grant      (amo_grant),
      .grant_index(amo_grant_index)
  );

  assign amo_granted              = entry_amo[amo_grant_index];
  assign trk_dat_amo_valid        = amo_grant_valid;
  assign trk_dat_amo.trk          = amo_grant_index;
  assign trk_dat_amo.old_line     = entry_buf_line[amo_grant_index];
  assign trk_dat_amo.operand_line = entry_operand_line[amo_grant_index];
  assign trk_dat_amo.opcode       = entry_opcode[amo_grant_index];
  assign trk_dat_amo.size         = amo_granted.size;
  assign trk_dat_amo.amo_op       = amo_granted.amo_op;
  assign trk_dat_amo.data_id      = amo_granted.offset[LINE_OFS_W-1];
  assign trk_dat_amo.offset       = amo_granted.offset[BEAT_OFS_W-1:0];
  assign amo_accepted             = amo_fire ? amo_grant : '0;

  // ==========================================================================
  // Memory reads
  // ==========================================================================

  logic                   ar_grant_valid;
  logic     [NUM_TRK-1:0] ar_grant;
  trk_idx_t               ar_grant_index;
  logic                   ar_queued_fire;
  line_t                  fast_ar_line;
  line_t                  queued_ar_line;

  // A direct read leaves in D3 so that ARVALID rises in the next cycle; the
  // trackers that wait for a read go when D3 has none
  assign fast_ar_valid = dir_done && (dir_flow.mem_read == MRD_DIRECT) && !trk_flow_to_buffer(
      dir_flow
  );

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_ar_want),
      .advance    (ar_queued_fire),
      .grant_valid(ar_grant_valid),
      .grant      (ar_grant),
      .grant_index(ar_grant_index)
  );

  // Both lines are selected before the late flow decision picks one
  assign fast_ar_line     = haz_trk_line[dir_trk];
  assign queued_ar_line   = haz_trk_line[ar_grant_index];
  assign trk_axi_ar_valid = fast_ar_valid || ar_grant_valid;
  assign trk_axi_ar.trk   = fast_ar_valid ? dir_trk : ar_grant_index;
  assign trk_axi_ar.line  = fast_ar_valid ? fast_ar_line : queued_ar_line;

  assign fast_ar_accepted = fast_ar_valid && axi_trk_ar_ready;
  assign ar_queued_fire   = !fast_ar_valid && ar_grant_valid && axi_trk_ar_ready;
  assign ar_accepted      = ar_queued_fire ? ar_grant : '0;

  // ==========================================================================
  // Memory writes
  // ==========================================================================

  logic                   aw_grant_valid;
  logic     [NUM_TRK-1:0] aw_grant;
  trk_idx_t               aw_grant_index;
  logic                   aw_fire;

  mhn_rr_arb #(
      .N(NUM_TRK)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_aw_want),
      .advance    (aw_fire),
      .grant_valid(aw_grant_valid),
      .grant      (aw_grant),
      .grant_index(aw_grant_index)
  );

  logic        binv_aw_turn;
  logic        take_binv_aw;
  trk_axi_aw_t tracker_aw;

  assign tracker_aw.agent      = agent_of_trk(aw_grant_index);
  assign tracker_aw.line       = haz_trk_line[aw_grant_index];
  assign tracker_aw.buf_line   = entry_buf_line[aw_grant_index];
  assign tracker_aw.want_bresp = entry_want_bresp[aw_grant_index];

  // Slots and trackers take turns while both wait
  assign take_binv_aw          = binv_aw_valid && (!aw_grant_valid || binv_aw_turn);
  assign trk_axi_aw_valid      = aw_grant_valid || binv_aw_valid;
  assign trk_axi_aw            = take_binv_aw ? binv_aw : tracker_aw;
  assign aw_fire               = aw_grant_valid && !take_binv_aw && axi_trk_aw_ready;
  assign aw_accepted           = aw_fire ? aw_grant : '0;
  assign binv_aw_ready         = take_binv_aw && axi_trk_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_aw_turn <= 1'b0;
    end else if (trk_axi_aw_valid && axi_trk_aw_ready) begin
      binv_aw_turn <= !take_binv_aw;
    end
  end

endmodule
