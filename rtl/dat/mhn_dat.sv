// ============================================================================
// mhn_dat.sv : Eight-line data buffer with byte merge
// ============================================================================

module mhn_dat
  import mhn_pkg::*;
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
    output logic                         dat_trk_alloc_ready,
    output logic          [DATBUF_W-1:0] dat_trk_alloc_line,
    input  logic                         trk_dat_send_valid,
    input  trk_dat_send_t                trk_dat_send,
    output logic                         dat_trk_send_ready,
    input  logic                         trk_dat_free_valid,
    input  logic          [DATBUF_W-1:0] trk_dat_free_line,
    output logic                         dat_trk_evt_valid,
    output dat_trk_evt_t                 dat_trk_evt,
    output trk_idx_t                     dat_trk_rid,
    input  trk_dat_rhdr_t                trk_dat_rhdr,

    // Memory master
    input logic                axi_dat_wq_valid,
    input logic [DATBUF_W-1:0] axi_dat_wq_line,

    // Registers
    output logic       dat_csr_unexp_valid,
    output unexp_log_t dat_csr_unexp
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int NumLines = NUM_DATBUF;
  localparam int NumBeats = 2;
  localparam int NumSlots = NumLines * NumBeats;
  localparam int SlotW = DATBUF_W + 1;
  localparam int NumKinds = 3;
  localparam int KindW = 2;
  localparam int NumEvents = NumLines * NumKinds;
  localparam int EventW = $clog2(NumEvents);
  localparam int SendDepth = 2;
  localparam int SendCountW = $clog2(SendDepth + 1);
  localparam int WriteCountW = $clog2(NUM_DATBUF + 1);

  // Kind index of a message, equal to its event encoding
  localparam int KindWrite = 0;
  localparam int KindSnoop = 1;
  localparam int KindMemory = 2;

  typedef logic [DATBUF_W-1:0] line_idx_t;
  typedef logic [SlotW-1:0] slot_idx_t;

  typedef struct packed {
    cstate_e   resp;
    logic      pass_dirty;
    logic      fwded;
    resp_err_e err;
  } msg_hdr_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_beat_t;

  function automatic resp_err_e axi_err(logic [1:0] resp);
    if (resp == AXI_RESP_SLVERR) begin
      return ERR_DERR;
    end
    if (resp == AXI_RESP_DECERR) begin
      return ERR_NDERR;
    end
    return ERR_OK;
  endfunction

  // ==========================================================================
  // Line state
  // ==========================================================================

  logic          [   NumLines-1:0]                    line_owned;
  agent_t                                             line_owner      [NumLines];
  logic          [ SendCountW-1:0]                    line_sends      [NumLines];
  logic          [WriteCountW-1:0]                    line_writes     [NumLines];
  logic          [   NumLines-1:0][NumKinds-1:0][1:0] line_seen;
  logic          [   NumLines-1:0][NumKinds-1:0]      line_event;
  msg_hdr_t                                           line_hdr        [NumLines] [NumKinds];

  // Per beat slot: full line data present, and bytes written by write data
  logic          [   NumSlots-1:0]                    slot_full;
  logic          [   NumSlots-1:0][    BE_W-1:0]      slot_written;
  logic          [   NumSlots-1:0][    BE_W-1:0][7:0] slot_data;

  // Next state
  logic          [   NumLines-1:0]                    line_owned_next;
  logic          [ SendCountW-1:0]                    line_sends_next [NumLines];
  logic          [WriteCountW-1:0]                    line_writes_next[NumLines];
  logic          [   NumLines-1:0][NumKinds-1:0]      line_event_next;
  logic          [   NumLines-1:0]                    line_free_next;

  // ==========================================================================
  // Reservation
  // ==========================================================================

  logic                                               alloc_ready_q;
  line_idx_t                                          alloc_line_q;
  logic                                               alloc_fire;
  logic                                               free_fire;
  logic                                               send_push;
  logic                                               send_pop;
  // free_line takes effect when the send is accepted, not at the head
  /* verilator lint_off UNUSEDSIGNAL */
  trk_dat_send_t                                      send_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               wq_pop;
  line_idx_t                                          wq_head;
  line_idx_t                                          alloc_line_next;

  assign dat_trk_alloc_ready = alloc_ready_q;
  assign dat_trk_alloc_line  = alloc_line_q;
  assign alloc_fire          = trk_dat_alloc_valid && alloc_ready_q;
  assign free_fire           = trk_dat_free_valid;

  // Owner and pending-use counts
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      line_owned_next[line]  = line_owned[line];
      line_sends_next[line]  = line_sends[line];
      line_writes_next[line] = line_writes[line];

      if (alloc_fire && alloc_line_q == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b1;
      end
      if (free_fire && trk_dat_free_line == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b0;
      end
      if (send_push && trk_dat_send.free_line && trk_dat_send.line == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b0;
      end

      if (send_push && trk_dat_send.line == line_idx_t'(line)) begin
        line_sends_next[line] = line_sends_next[line] + 1'b1;
      end
      if (send_pop && send_head.line == line_idx_t'(line)) begin
        line_sends_next[line] = line_sends_next[line] - 1'b1;
      end

      if (axi_dat_wq_valid && axi_dat_wq_line == line_idx_t'(line)) begin
        line_writes_next[line] = line_writes_next[line] + 1'b1;
      end
      if (wq_pop && wq_head == line_idx_t'(line)) begin
        line_writes_next[line] = line_writes_next[line] - 1'b1;
      end
    end
  end

  // A line stays out of the free pool until its sends, writes and events are out
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      line_free_next[line] = !line_owned_next[line] && (line_sends_next[line] == '0) &&
          (line_writes_next[line] == '0) && !(|line_event_next[line]);
    end
  end

  // Lowest free line, offered from a register
  always_comb begin
    alloc_line_next = '0;
    for (int line = NumLines - 1; line >= 0; line--) begin
      if (line_free_next[line]) begin
        alloc_line_next = line_idx_t'(line);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_owned    <= '0;
      alloc_ready_q <= 1'b0;
      alloc_line_q  <= '0;
      for (int line = 0; line < NumLines; line++) begin
        line_sends[line]  <= '0;
        line_writes[line] <= '0;
        line_owner[line]  <= '0;
      end
    end else begin
      line_owned    <= line_owned_next;
      alloc_ready_q <= |line_free_next;
      alloc_line_q  <= alloc_line_next;
      for (int line = 0; line < NumLines; line++) begin
        line_sends[line]  <= line_sends_next[line];
        line_writes[line] <= line_writes_next[line];
        if (alloc_fire && alloc_line_q == line_idx_t'(line)) begin
          line_owner[line] <= trk_dat_alloc_agent;
        end
      end
    end
  end

  // ==========================================================================
  // DAT in
  // ==========================================================================

  logic                      in_ready_q;
  logic                      in_valid_d1;
  // The slice ignores tgt_id and err of the flits it receives
  /* verilator lint_off UNUSEDSIGNAL */
  dat_flit_t                 in_flit_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      in_known_d1;
  logic       [   KindW-1:0] in_kind_d1;
  logic                      in_snoop_d1;
  logic                      in_fwded_d1;
  agent_t                    in_agent_d1;
  logic                      in_named_d1;
  logic       [NumLines-1:0] in_match_d1;
  line_idx_t                 in_line_d1;
  logic                      in_dup_d1;
  logic                      in_accept_d1;
  logic                      in_complete_d1;
  logic                      unexp_valid_q;
  unexp_log_t                unexp_q;

  assign dat_in_ready = in_ready_q;

  // Input register; every flit is taken, because lines are reserved in advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q  <= 1'b0;
      in_valid_d1 <= 1'b0;
    end else begin
      in_ready_q  <= 1'b1;
      in_valid_d1 <= dat_in_valid && in_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_in_valid && in_ready_q) begin
      in_flit_d1 <= dat_in_flit;
    end
  end

  // Message kind, and the agent named by DBID or TxnID
  always_comb begin
    in_known_d1 = 1'b1;
    in_kind_d1  = KindW'(KindWrite);
    in_fwded_d1 = 1'b0;
    in_agent_d1 = agent_of_trk(trk_idx_t'(in_flit_d1.dbid));
    in_named_d1 = (in_flit_d1.dbid < dbid_t'(NUM_TRK));
    case (in_flit_d1.opcode)
      DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA: begin
        in_kind_d1 = KindW'(KindWrite);
      end
      DAT_SNP_RESP_DATA: begin
        in_kind_d1  = KindW'(KindSnoop);
        in_agent_d1 = snp_txn_agent(in_flit_d1.txn_id);
        in_named_d1 = snp_txn_known(in_flit_d1.txn_id);
      end
      DAT_SNP_RESP_DATA_FWDED: begin
        in_kind_d1  = KindW'(KindSnoop);
        in_agent_d1 = snp_txn_agent(in_flit_d1.txn_id);
        in_named_d1 = snp_txn_known(in_flit_d1.txn_id);
        in_fwded_d1 = 1'b1;
      end
      default: in_known_d1 = 1'b0;
    endcase
  end

  // Owned lines of the agent that are not being sent or written
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      in_match_d1[line] = line_owned[line] && in_named_d1 && (in_agent_d1 == line_owner[line]) &&
          (line_sends[line] == '0) && (line_writes[line] == '0);
    end
  end

  // An agent with two lines receives DAT in data in the lower one
  always_comb begin
    in_line_d1 = '0;
    for (int line = NumLines - 1; line >= 0; line--) begin
      if (in_match_d1[line]) begin
        in_line_d1 = line_idx_t'(line);
      end
    end
  end

  // DAT in carries write or snoop data only, so one bit selects its kind
  assign in_snoop_d1 = (in_kind_d1 == KindW'(KindSnoop));
  assign in_dup_d1 = line_seen[in_line_d1][{1'b0, in_snoop_d1}][in_flit_d1.data_id];
  assign in_accept_d1 = in_valid_d1 && in_known_d1 && (|in_match_d1) && !in_dup_d1;
  assign in_complete_d1 = in_accept_d1 && line_seen[in_line_d1][{1'b0, in_snoop_d1}][!in_flit_d1.data_id];

  // Unexpected flits are logged and dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexp_valid_q <= 1'b0;
      unexp_q       <= '0;
    end else begin
      unexp_valid_q <= in_valid_d1 && !in_accept_d1;
      if (in_valid_d1 && !in_accept_d1) begin
        unexp_q.is_dat <= 1'b1;
        unexp_q.src_id <= in_flit_d1.src_id;
        unexp_q.txn_id <= in_flit_d1.txn_id;
        unexp_q.opcode <= {1'b0, in_flit_d1.opcode};
      end
    end
  end

  assign dat_csr_unexp_valid = unexp_valid_q;
  assign dat_csr_unexp       = unexp_q;

  // ==========================================================================
  // AXI R
  // ==========================================================================

  r_beat_t                 r_port_beat;
  logic                    r_valid;
  logic                    r_ready;
  r_beat_t                 r_beat;
  logic      [NUM_TRK-1:0] r_toggle;
  logic                    r_data_id;
  logic                    r_fire;
  logic                    r_to_buffer;
  logic                    r_to_out;
  logic                    r_complete;
  line_idx_t               r_line;

  assign r_port_beat.id   = m_axi_rid;
  assign r_port_beat.resp = m_axi_rresp;
  assign r_port_beat.last = m_axi_rlast;
  assign r_port_beat.data = m_axi_rdata;

  mhn_skid #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (r_port_beat),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_beat)
  );

  // Header lookup in the trackers, in the same cycle
  assign dat_trk_rid = trk_idx_t'(r_beat.id);
  assign r_data_id   = r_toggle[dat_trk_rid];
  assign r_line      = trk_dat_rhdr.line;
  assign r_to_buffer = r_valid && trk_dat_rhdr.to_buffer;
  assign r_to_out    = r_valid && !trk_dat_rhdr.to_buffer;
  assign r_fire      = r_valid && r_ready;
  assign r_complete  = r_to_buffer && line_seen[r_line][KindMemory][!r_data_id];

  // Beat order per ID, resynchronized by RLAST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_toggle <= '0;
    end else if (r_fire) begin
      r_toggle[dat_trk_rid] <= !r_beat.last;
    end
  end

  // ==========================================================================
  // Message tracking and events
  // ==========================================================================

  logic         [NumEvents-1:0] event_request;
  logic                         event_grant_valid;
  logic         [   EventW-1:0] event_index;
  line_idx_t                    event_line;
  logic         [    KindW-1:0] event_kind;
  msg_hdr_t                     event_hdr;
  logic                         event_valid_q;
  dat_trk_evt_t                 event_q;

  always_comb begin
    event_request = '0;
    for (int line = 0; line < NumLines; line++) begin
      for (int kind = 0; kind < NumKinds; kind++) begin
        event_request[kind*NumLines+line] = line_event[line][kind];
      end
    end
  end

  // The one-hot grant is not needed beside its index
  /* verilator lint_off PINCONNECTEMPTY */
  mhn_rr_arb #(
      .N(NumEvents)
  ) u_event_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_request),
      .advance    (1'b1),
      .grant_valid(event_grant_valid),
      .grant      (),
      .grant_index(event_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign event_line = event_index[DATBUF_W-1:0];
  assign event_kind = event_index[EventW-1:DATBUF_W];

  always_comb begin
    event_hdr = line_hdr[event_line][KindMemory];
    if (event_kind == KindW'(KindWrite)) begin
      event_hdr = line_hdr[event_line][KindWrite];
    end else if (event_kind == KindW'(KindSnoop)) begin
      event_hdr = line_hdr[event_line][KindSnoop];
    end
  end

  // Beats seen, pending events and message headers
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      for (int kind = 0; kind < NumKinds; kind++) begin
        line_event_next[line][kind] = line_event[line][kind] &&
            !(event_grant_valid && event_line == line_idx_t'(line) &&
              event_kind == KindW'(kind));
        if (in_complete_d1 && in_line_d1 == line_idx_t'(line) && in_kind_d1 == KindW'(kind)) begin
          line_event_next[line][kind] = 1'b1;
        end
        if (r_complete && r_line == line_idx_t'(line) && kind == KindMemory) begin
          line_event_next[line][kind] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_seen  <= '0;
      line_event <= '0;
      for (int line = 0; line < NumLines; line++) begin
        for (int kind = 0; kind < NumKinds; kind++) begin
          line_hdr[line][kind] <= '0;
        end
      end
    end else begin
      line_event <= line_event_next;
      for (int line = 0; line < NumLines; line++) begin
        if (alloc_fire && alloc_line_q == line_idx_t'(line)) begin
          line_seen[line] <= '0;
        end

        // DAT in beat; the first beat of a message loads the header
        if (in_accept_d1 && in_line_d1 == line_idx_t'(line)) begin
          if (in_complete_d1) begin
            line_seen[line][{1'b0, in_snoop_d1}] <= 2'b00;
          end else begin
            line_seen[line][{1'b0, in_snoop_d1}][in_flit_d1.data_id] <= 1'b1;
          end
          if (line_seen[line][{1'b0, in_snoop_d1}] == 2'b00) begin
            line_hdr[line][{1'b0, in_snoop_d1}].resp       <= in_flit_d1.resp;
            line_hdr[line][{1'b0, in_snoop_d1}].pass_dirty <= in_flit_d1.pass_dirty;
            line_hdr[line][{1'b0, in_snoop_d1}].fwded      <= in_fwded_d1;
          end else begin
            line_hdr[line][{1'b0, in_snoop_d1}].resp <= in_flit_d1.resp;
            line_hdr[line][{
              1'b0, in_snoop_d1
            }].pass_dirty <= line_hdr[line][{1'b0, in_snoop_d1}].pass_dirty | in_flit_d1.pass_dirty;
            line_hdr[line][{
              1'b0, in_snoop_d1
            }].fwded <= line_hdr[line][{1'b0, in_snoop_d1}].fwded | in_fwded_d1;
          end
          line_hdr[line][{1'b0, in_snoop_d1}].err <= ERR_OK;
        end

        // Memory beat; the worse error of the two beats is kept
        if (r_to_buffer && r_line == line_idx_t'(line)) begin
          if (r_complete) begin
            line_seen[line][KindMemory] <= 2'b00;
          end else begin
            line_seen[line][KindMemory][r_data_id] <= 1'b1;
          end
          if (line_seen[line][KindMemory] == 2'b00 || axi_err(
                  r_beat.resp
              ) > line_hdr[line][KindMemory].err) begin
            line_hdr[line][KindMemory].err <= axi_err(r_beat.resp);
          end
          line_hdr[line][KindMemory].resp       <= ST_I;
          line_hdr[line][KindMemory].pass_dirty <= 1'b0;
          line_hdr[line][KindMemory].fwded      <= 1'b0;
        end
      end
    end
  end

  // Registered event pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      event_valid_q <= event_grant_valid;
      if (event_grant_valid) begin
        event_q.agent      <= line_owner[event_line];
        event_q.kind       <= dat_evt_e'(event_kind);
        event_q.resp       <= event_hdr.resp;
        event_q.pass_dirty <= event_hdr.pass_dirty;
        event_q.fwded      <= event_hdr.fwded;
        event_q.err        <= event_hdr.err;
      end
    end
  end

  assign dat_trk_evt_valid = event_valid_q;
  assign dat_trk_evt       = event_q;

  // ==========================================================================
  // Line storage
  // ==========================================================================

  // Write data lands on its byte enables. Snoop and memory data fill only the
  // bytes that write data has not written, so either may arrive first.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    localparam line_idx_t SlotLine = line_idx_t'(slot / NumBeats);
    localparam logic SlotBeat = 1'(slot % NumBeats);

    logic            in_hit;
    logic            r_hit;
    logic [BE_W-1:0] in_bytes;
    logic [BE_W-1:0] r_bytes;

    assign in_hit = in_accept_d1 && in_line_d1 == SlotLine && in_flit_d1.data_id == SlotBeat;
    assign r_hit  = r_to_buffer && r_line == SlotLine && r_data_id == SlotBeat;

    always_comb begin
      if (in_kind_d1 == KindW'(KindWrite)) begin
        in_bytes = {BE_W{in_hit}} & in_flit_d1.be;
      end else begin
        in_bytes = {BE_W{in_hit}} & ~slot_written[slot];
      end
      r_bytes = {BE_W{r_hit}} & ~slot_written[slot] & ~in_bytes;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else if (alloc_fire && alloc_line_q == SlotLine) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else begin
        if ((in_hit && in_kind_d1 != KindW'(KindWrite)) || r_hit) begin
          slot_full[slot] <= 1'b1;
        end
        if (in_hit && in_kind_d1 == KindW'(KindWrite)) begin
          slot_written[slot] <= slot_written[slot] | in_flit_d1.be;
        end
      end
    end

    for (genvar byte_index = 0; byte_index < BE_W; byte_index++) begin : gen_byte
      always_ff @(posedge clk) begin
        if (in_bytes[byte_index]) begin
          slot_data[slot][byte_index] <= in_flit_d1.data[byte_index*8+:8];
        end else if (r_bytes[byte_index]) begin
          slot_data[slot][byte_index] <= r_beat.data[byte_index*8+:8];
        end
      end
    end
  end

  // ==========================================================================
  // Buffer sends
  // ==========================================================================

  logic      send_valid;
  logic      send_beat_q;
  slot_idx_t send_slot;

  // Per-line counts stand in for the occupancy
  /* verilator lint_off PINCONNECTEMPTY */
  mhn_fifo #(
      .WIDTH($bits(trk_dat_send_t)),
      .DEPTH(SendDepth)
  ) u_send_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(trk_dat_send_valid),
      .push_ready(dat_trk_send_ready),
      .push_data (trk_dat_send),
      .pop_valid (send_valid),
      .pop_ready (send_pop),
      .pop_data  (send_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_push = trk_dat_send_valid && dat_trk_send_ready;
  assign send_slot = {send_head.line, send_beat_q};

  // ==========================================================================
  // DAT out
  // ==========================================================================

  logic      out_valid_q;
  dat_flit_t out_flit_q;
  logic      out_load;
  logic      out_grant_r;
  logic      out_grant_send;
  logic      out_last_send_q;
  dat_flit_t r_flit;
  dat_flit_t send_flit;

  // R beats and buffer sends alternate when both are waiting
  assign out_load       = !out_valid_q || dat_out_ready;
  assign out_grant_r    = r_to_out && (!send_valid || out_last_send_q);
  assign out_grant_send = send_valid && !out_grant_r;
  assign r_ready        = r_to_buffer || (out_load && out_grant_r);
  assign send_pop       = out_load && out_grant_send && send_beat_q;

  always_comb begin
    r_flit            = '0;
    r_flit.tgt_id     = trk_dat_rhdr.tgt_id;
    r_flit.src_id     = strap_node_id;
    r_flit.txn_id     = trk_dat_rhdr.txn_id;
    r_flit.opcode     = DAT_COMP_DATA;
    r_flit.dbid       = dbid_t'(r_beat.id);
    r_flit.resp       = trk_dat_rhdr.resp;
    r_flit.pass_dirty = 1'b0;
    r_flit.err        = axi_err(r_beat.resp);
    r_flit.data_id    = r_data_id;
    r_flit.be         = '1;
    r_flit.data       = r_beat.data;
  end

  always_comb begin
    send_flit            = '0;
    send_flit.tgt_id     = send_head.tgt_id;
    send_flit.src_id     = strap_node_id;
    send_flit.txn_id     = send_head.txn_id;
    send_flit.opcode     = DAT_COMP_DATA;
    send_flit.dbid       = send_head.dbid;
    send_flit.resp       = send_head.resp;
    send_flit.pass_dirty = 1'b0;
    send_flit.err        = send_head.err;
    send_flit.data_id    = send_beat_q;
    send_flit.be         = '1;
    send_flit.data       = slot_data[send_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      out_last_send_q <= 1'b0;
      send_beat_q     <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= out_grant_r || out_grant_send;
      if (out_grant_r || out_grant_send) begin
        out_last_send_q <= out_grant_send;
      end
      if (out_grant_send) begin
        send_beat_q <= !send_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && out_grant_r) begin
      out_flit_q <= r_flit;
    end else if (out_load && out_grant_send) begin
      out_flit_q <= send_flit;
    end
  end

  assign dat_out_valid = out_valid_q;
  assign dat_out_flit  = out_flit_q;

  // ==========================================================================
  // AXI W
  // ==========================================================================

  logic                        wq_valid;
  logic                        w_beat_q;
  slot_idx_t                   w_slot;

  // Read only by the bound checker, because the queue cannot refuse a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        wq_push_ready;
  logic      [WriteCountW-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mhn_fifo #(
      .WIDTH(DATBUF_W),
      .DEPTH(NUM_DATBUF)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_dat_wq_valid),
      .push_ready(wq_push_ready),
      .push_data (axi_dat_wq_line),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     (wq_count)
  );

  // Beats come straight from the line, which holds still until its write is out
  assign w_slot       = {wq_head, w_beat_q};
  assign m_axi_wvalid = wq_valid;
  assign m_axi_wdata  = slot_data[w_slot];
  assign m_axi_wstrb  = slot_full[w_slot] ? '1 : slot_written[w_slot];
  assign m_axi_wlast  = w_beat_q;
  assign wq_pop       = wq_valid && m_axi_wready && w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (wq_valid && m_axi_wready) begin
      w_beat_q <= !w_beat_q;
    end
  end

endmodule
