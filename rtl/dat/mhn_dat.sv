// ============================================================================
// mhn_dat.sv : Eight-line data buffer with byte merge
// ============================================================================

module mhn_dat
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // DAT in
    input  logic      dat_in_valid,
    output logic      dat_in_ready,
    input  dat_flit_t dat_in_flit,

    // DAT out
    output logic      dat_out_valid,
    input  logic      dat_out_ready,
    output dat_flit_t dat_out_flit,

    // AXI4 read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // AXI4 write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // Trackers
    input  logic                         trk_dat_alloc_valid,
    input  agent_t                       trk_dat_alloc_agent,
    input  buf_kind_t                    trk_dat_alloc_kind,
    output logic                         dat_trk_alloc_ready,
    output logic          [DATBUF_W-1:0] dat_trk_alloc_line,
    input  logic                         trk_dat_send_valid,
    input  trk_dat_send_t                trk_dat_send,
    output logic                         dat_trk_send_ready,
    input  logic                         trk_dat_free_valid,
    input  logic          [DATBUF_W-1:0] trk_dat_free_line,
    output logic                         dat_trk_evt_valid,
    output dat_trk_evt_t                 dat_trk_evt,
    output node_id_t                     dat_snp_evt_src_id,
    output trk_idx_t                     dat_trk_rid,
    input  trk_dat_rhdr_t                trk_dat_rhdr,
    output logic                         dat_trk_rlast,
    input  dbid_t                        trk_dat_rdbid,
    output logic                         dat_trk_rbeat_valid,
    input  logic                         trk_dat_amo_valid,
    input  trk_dat_amo_t                 trk_dat_amo,
    output logic                         dat_trk_amo_ready,
    output logic                         dat_trk_amo_done_valid,
    output trk_idx_t                     dat_trk_amo_done_trk,

    // Memory master
    input logic                axi_dat_wq_valid,
    input logic [DATBUF_W-1:0] axi_dat_wq_line,

    // Registers
    output logic       dat_csr_unexp_valid,
    output unexp_log_t dat_csr_unexp
);

  // ==========================================================================
  // Parameters and nets
  // ==========================================================================

  localparam int NumKinds = 3;
  localparam int NumSlots = NUM_DATBUF * 2;
  localparam int SendDepth = 2;
  localparam int SendCountW = $clog2(SendDepth + 2);
  localparam int WriteCountW = $clog2(NUM_DATBUF + 1);
  localparam int SlotW = DATBUF_W + 1;

  // Line state
  logic                                          alloc_fire;
  logic          [ NUM_DATBUF-1:0]               line_owned;
  agent_t                                        line_owner         [NUM_DATBUF];
  buf_kind_t     [ NUM_DATBUF-1:0]               line_kind;
  logic          [ NUM_DATBUF-1:0]               line_still;
  logic          [ NUM_DATBUF-1:0]               event_pending_next;
  logic          [ NUM_DATBUF-1:0][         1:0] seen_write;
  logic          [ NUM_DATBUF-1:0][         1:0] seen_snoop;
  logic          [ NUM_DATBUF-1:0][         1:0] seen_memory;

  // DAT in beat
  logic                                          in_accept;
  logic          [   DATBUF_W-1:0]               in_line;
  logic                                          in_snoop;
  logic                                          in_fwded;
  logic                                          in_complete;

  // Memory beat
  logic                                          r_write_ready;
  logic                                          r_to_buffer;
  logic                                          r_to_out;
  logic          [   DATBUF_W-1:0]               r_line;
  logic                                          r_data_id;
  logic                                          r_complete;
  dbid_t                                         r_dbid;
  trk_dat_rhdr_t                                 r_hdr;
  resp_err_e                                     r_err;
  logic          [ AXI_DATA_W-1:0]               r_data;
  logic                                          r_out_taken;

  // Store reads
  logic          [       BE_W-1:0]               w_read_be;
  logic          [       BE_W-1:0]               send_read_be;
  logic          [     DATA_W-1:0]               read_data;
  logic                                          w_read_valid;
  logic          [      SlotW-1:0]               w_read_slot;
  logic                                          w_read_grant;
  logic                                          send_read_valid;
  logic          [      SlotW-1:0]               send_read_slot;
  logic                                          send_read_grant;
  logic                                          amo_read_valid;
  logic          [      SlotW-1:0]               amo_read_slot;
  logic                                          amo_read_grant;

  // Sends and writes
  logic                                          send_push;
  logic                                          send_release;
  logic          [   DATBUF_W-1:0]               send_release_line;
  logic                                          wq_release;
  logic          [   DATBUF_W-1:0]               wq_release_line;

  // Atomic run
  logic          [      SlotW-1:0]               amo_operand_slot;
  logic          [       BE_W-1:0]               amo_operand_be;
  logic                                          amo_write_valid;
  logic                                          amo_write_ready;
  logic          [      SlotW-1:0]               amo_write_slot;
  logic                                          amo_write_operand;
  logic          [       BE_W-1:0]               amo_write_be;
  logic          [     DATA_W-1:0]               amo_write_data;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ SendCountW-1:0]               line_sends         [NUM_DATBUF];
  logic          [WriteCountW-1:0]               line_writes        [NUM_DATBUF];
  logic          [ NUM_DATBUF-1:0][NumKinds-1:0] line_event;
  logic          [            1:0]               in_kind;
  logic                                          r_head_buffer;
  logic                                          send_valid;
  logic                                          out_fire;
  logic                                          out_sel_r;
  logic                                          wq_push_ready;
  logic          [WriteCountW-1:0]               wq_count;
  logic                                          amo_take;
  logic                                          store_write_valid;
  logic          [      SlotW-1:0]               store_write_slot;
  logic          [       BE_W-1:0]               store_write_be;
  logic          [     DATA_W-1:0]               store_write_data;
  logic                                          store_read_valid;
  logic          [      SlotW-1:0]               store_read_slot;
  logic          [   NumSlots-1:0]               slot_full;
  logic          [   NumSlots-1:0][    BE_W-1:0] slot_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_kind = {1'b0, in_snoop};

  // ==========================================================================
  // Reservation and use counts
  // ==========================================================================

  mhn_dat_lines #(
      .SEND_COUNT_W (SendCountW),
      .WRITE_COUNT_W(WriteCountW)
  ) u_lines (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_dat_alloc_valid(trk_dat_alloc_valid),
      .trk_dat_alloc_agent(trk_dat_alloc_agent),
      .trk_dat_alloc_kind (trk_dat_alloc_kind),
      .dat_trk_alloc_ready(dat_trk_alloc_ready),
      .dat_trk_alloc_line (dat_trk_alloc_line),
      .trk_dat_free_valid (trk_dat_free_valid),
      .trk_dat_free_line  (trk_dat_free_line),
      .send_push          (send_push),
      .send_push_line     (trk_dat_send.line),
      .send_push_free     (trk_dat_send.free_line),
      .send_pop           (send_release),
      .send_pop_line      (send_release_line),
      .wq_push            (axi_dat_wq_valid),
      .wq_push_line       (axi_dat_wq_line),
      .wq_pop             (wq_release),
      .wq_pop_line        (wq_release_line),
      .event_pending_next (event_pending_next),
      .alloc_fire         (alloc_fire),
      .line_owned         (line_owned),
      .line_owner         (line_owner),
      .line_kind          (line_kind),
      .line_sends         (line_sends),
      .line_writes        (line_writes),
      .line_still         (line_still)
  );

  // ==========================================================================
  // DAT in and AXI R
  // ==========================================================================

  mhn_dat_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .dat_in_valid       (dat_in_valid),
      .dat_in_ready       (dat_in_ready),
      .dat_in_flit        (dat_in_flit),
      .line_owned         (line_owned),
      .line_owner         (line_owner),
      .line_kind          (line_kind),
      .line_still         (line_still),
      .seen_write         (seen_write),
      .seen_snoop         (seen_snoop),
      .in_accept          (in_accept),
      .in_line            (in_line),
      .in_snoop           (in_snoop),
      .in_fwded           (in_fwded),
      .in_complete        (in_complete),
      .dat_csr_unexp_valid(dat_csr_unexp_valid),
      .dat_csr_unexp      (dat_csr_unexp)
  );

  mhn_dat_read u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .dat_trk_rid        (dat_trk_rid),
      .trk_dat_rhdr       (trk_dat_rhdr),
      .dat_trk_rlast      (dat_trk_rlast),
      .trk_dat_rdbid      (trk_dat_rdbid),
      .dat_trk_rbeat_valid(dat_trk_rbeat_valid),
      .seen_memory        (seen_memory),
      .r_out_taken        (r_out_taken),
      .r_write_ready      (r_write_ready),
      .r_head_buffer      (r_head_buffer),
      .r_to_buffer        (r_to_buffer),
      .r_to_out           (r_to_out),
      .r_line             (r_line),
      .r_data_id          (r_data_id),
      .r_complete         (r_complete),
      .r_dbid             (r_dbid),
      .r_hdr              (r_hdr),
      .r_err              (r_err),
      .r_data             (r_data)
  );

  // ==========================================================================
  // Messages and events
  // ==========================================================================

  mhn_dat_msg #(
      .NUM_KINDS(NumKinds)
  ) u_msg (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_fire        (alloc_fire),
      .alloc_line        (dat_trk_alloc_line),
      .in_accept         (in_accept),
      .in_line           (in_line),
      .in_snoop          (in_snoop),
      .in_data_id        (dat_in_flit.data_id),
      .in_complete       (in_complete),
      .in_resp           (dat_in_flit.resp),
      .in_pass_dirty     (dat_in_flit.pass_dirty),
      .in_fwded          (in_fwded),
      .in_src_id         (dat_in_flit.src_id),
      .r_to_buffer       (r_to_buffer),
      .r_line            (r_line),
      .r_data_id         (r_data_id),
      .r_complete        (r_complete),
      .r_err             (r_err),
      .line_owner        (line_owner),
      .seen_write        (seen_write),
      .seen_snoop        (seen_snoop),
      .seen_memory       (seen_memory),
      .line_event        (line_event),
      .event_pending_next(event_pending_next),
      .dat_trk_evt_valid (dat_trk_evt_valid),
      .dat_trk_evt       (dat_trk_evt),
      .dat_snp_evt_src_id(dat_snp_evt_src_id)
  );

  // ==========================================================================
  // Line store
  // ==========================================================================

  mhn_dat_store #(
      .SLOT_W   (SlotW),
      .NUM_SLOTS(NumSlots)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_fire       (alloc_fire),
      .alloc_line       (dat_trk_alloc_line),
      .in_accept        (in_accept),
      .in_line          (in_line),
      .in_data_id       (dat_in_flit.data_id),
      .in_write         (!in_snoop),
      .in_be            (dat_in_flit.be),
      .in_data          (dat_in_flit.data),
      .r_write_ready    (r_write_ready),
      .r_to_buffer      (r_to_buffer),
      .r_line           (r_line),
      .r_data_id        (r_data_id),
      .r_data           (r_data),
      .amo_write_valid  (amo_write_valid),
      .amo_write_ready  (amo_write_ready),
      .amo_write_slot   (amo_write_slot),
      .amo_write_operand(amo_write_operand),
      .amo_write_be     (amo_write_be),
      .amo_write_data   (amo_write_data),
      .w_read_valid     (w_read_valid),
      .w_read_slot      (w_read_slot),
      .w_read_grant     (w_read_grant),
      .send_read_valid  (send_read_valid),
      .send_read_slot   (send_read_slot),
      .send_read_grant  (send_read_grant),
      .amo_read_valid   (amo_read_valid),
      .amo_read_slot    (amo_read_slot),
      .amo_read_grant   (amo_read_grant),
      .w_read_be        (w_read_be),
      .send_read_be     (send_read_be),
      .read_data        (read_data),
      .amo_operand_slot (amo_operand_slot),
      .amo_operand_be   (amo_operand_be),
      .store_write_valid(store_write_valid),
      .store_write_slot (store_write_slot),
      .store_write_be   (store_write_be),
      .store_write_data (store_write_data),
      .store_read_valid (store_read_valid),
      .store_read_slot  (store_read_slot),
      .slot_full        (slot_full),
      .slot_written     (slot_written)
  );

  // ==========================================================================
  // Atomics
  // ==========================================================================

  mhn_dat_amo #(
      .SLOT_W(SlotW)
  ) u_amo (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_dat_amo_valid     (trk_dat_amo_valid),
      .trk_dat_amo           (trk_dat_amo),
      .dat_trk_amo_ready     (dat_trk_amo_ready),
      .dat_trk_amo_done_valid(dat_trk_amo_done_valid),
      .dat_trk_amo_done_trk  (dat_trk_amo_done_trk),
      .amo_read_valid        (amo_read_valid),
      .amo_read_slot         (amo_read_slot),
      .amo_read_grant        (amo_read_grant),
      .read_data             (read_data),
      .amo_operand_slot      (amo_operand_slot),
      .amo_operand_be        (amo_operand_be),
      .amo_write_valid       (amo_write_valid),
      .amo_write_ready       (amo_write_ready),
      .amo_write_slot        (amo_write_slot),
      .amo_write_operand     (amo_write_operand),
      .amo_write_be          (amo_write_be),
      .amo_write_data        (amo_write_data),
      .amo_take              (amo_take)
  );

  // ==========================================================================
  // DAT out and AXI W
  // ==========================================================================

  mhn_dat_send #(
      .SEND_DEPTH(SendDepth),
      .SLOT_W    (SlotW)
  ) u_send (
      .clk               (clk),
      .rst_n             (rst_n),
      .strap_node_id     (strap_node_id),
      .trk_dat_send_valid(trk_dat_send_valid),
      .trk_dat_send      (trk_dat_send),
      .dat_trk_send_ready(dat_trk_send_ready),
      .r_to_out          (r_to_out),
      .r_hdr             (r_hdr),
      .r_dbid            (r_dbid),
      .r_data_id         (r_data_id),
      .r_err             (r_err),
      .r_data            (r_data),
      .r_out_taken       (r_out_taken),
      .send_read_valid   (send_read_valid),
      .send_read_slot    (send_read_slot),
      .send_read_grant   (send_read_grant),
      .send_read_be      (send_read_be),
      .read_data         (read_data),
      .send_push         (send_push),
      .send_release      (send_release),
      .send_release_line (send_release_line),
      .dat_out_valid     (dat_out_valid),
      .dat_out_ready     (dat_out_ready),
      .dat_out_flit      (dat_out_flit),
      .send_valid        (send_valid),
      .out_fire          (out_fire),
      .out_sel_r         (out_sel_r)
  );

  mhn_dat_write #(
      .SLOT_W       (SlotW),
      .WRITE_COUNT_W(WriteCountW)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .axi_dat_wq_valid(axi_dat_wq_valid),
      .axi_dat_wq_line (axi_dat_wq_line),
      .w_read_valid    (w_read_valid),
      .w_read_slot     (w_read_slot),
      .w_read_grant    (w_read_grant),
      .w_read_be       (w_read_be),
      .read_data       (read_data),
      .wq_release      (wq_release),
      .wq_release_line (wq_release_line),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .wq_push_ready   (wq_push_ready),
      .wq_count        (wq_count)
  );

endmodule
