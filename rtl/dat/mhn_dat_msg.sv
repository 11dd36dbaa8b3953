// ============================================================================
// mhn_dat_msg.sv : Message beats, headers and buffer events
// ============================================================================

module mhn_dat_msg
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int NUM_KINDS = 3
) (
    input logic clk,
    input logic rst_n,

    // Reservation clears the beats seen
    input logic                alloc_fire,
    input logic [DATBUF_W-1:0] alloc_line,

    // DAT in beat
    input logic                    in_accept,
    input logic     [DATBUF_W-1:0] in_line,
    input logic                    in_snoop,
    input logic                    in_data_id,
    input logic                    in_complete,
    input cstate_e                 in_resp,
    input logic                    in_pass_dirty,
    input logic                    in_fwded,
    input node_id_t                in_src_id,

    // Memory beat
    input logic                     r_to_buffer,
    input logic      [DATBUF_W-1:0] r_line,
    input logic                     r_data_id,
    input logic                     r_complete,
    input resp_err_e                r_err,

    input agent_t line_owner[NUM_DATBUF],

    // Beats seen and events pending
    output logic [NUM_DATBUF-1:0][          1:0] seen_write,
    output logic [NUM_DATBUF-1:0][          1:0] seen_snoop,
    output logic [NUM_DATBUF-1:0][          1:0] seen_memory,
    output logic [NUM_DATBUF-1:0][NUM_KINDS-1:0] line_event,
    output logic [NUM_DATBUF-1:0]                event_pending_next,

    // Trackers and snoop engine
    output logic         dat_trk_evt_valid,
    output dat_trk_evt_t dat_trk_evt,
    output node_id_t     dat_snp_evt_src_id
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Kind index of a message, equal to its event encoding
  localparam int KindWrite = 0;
  localparam int KindSnoop = 1;
  localparam int KindMemory = 2;
  localparam int KindW = 2;
  localparam int NumEvents = NUM_DATBUF * NUM_KINDS;
  localparam int EventW = $clog2(NumEvents);

  typedef logic [DATBUF_W-1:0] line_idx_t;

  // Headers of DAT in messages, where write data is never forwarded
  typedef struct packed {
    cstate_e resp;
    logic    pass_dirty;
  } write_hdr_t;

  typedef struct packed {
    cstate_e  resp;
    logic     pass_dirty;
    logic     fwded;
    node_id_t src_id;
  } snoop_hdr_t;

  write_hdr_t                                   write_hdr         [NUM_DATBUF];
  snoop_hdr_t                                   snoop_hdr         [NUM_DATBUF];
  resp_err_e                                    memory_err        [NUM_DATBUF];
  logic         [NUM_DATBUF-1:0][NUM_KINDS-1:0] line_event_next;
  logic         [ NumEvents-1:0]                event_request;
  logic                                         event_grant_valid;
  logic         [    EventW-1:0]                event_index;
  line_idx_t                                    event_line;
  logic         [     KindW-1:0]                event_kind;
  logic                                         event_valid_q;
  dat_trk_evt_t                                 event_q;
  node_id_t                                     event_src_id_q;

  // ==========================================================================
  // Pending events
  // ==========================================================================

  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        line_event_next[line][kind] = line_event[line][kind] &&
            !(event_grant_valid && event_line == line_idx_t'(line) &&
              event_kind == KindW'(kind));
      end
      if (in_complete && in_line == line_idx_t'(line)) begin
        line_event_next[line][in_snoop?KindSnoop : KindWrite] = 1'b1;
      end
      if (r_complete && r_line == line_idx_t'(line)) begin
        line_event_next[line][KindMemory] = 1'b1;
      end
      event_pending_next[line] = |line_event_next[line];
    end
  end

  // ==========================================================================
  // Beats seen and headers
  // ==========================================================================

  // The first beat of a message loads its header, the second merges into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_write  <= '0;
      seen_snoop  <= '0;
      seen_memory <= '0;
      line_event  <= '0;
      for (int line = 0; line < NUM_DATBUF; line++) begin
        write_hdr[line]  <= '0;
        snoop_hdr[line]  <= '0;
        memory_err[line] <= ERR_OK;
      end
    end else begin
      line_event <= line_event_next;
      for (int line = 0; line < NUM_DATBUF; line++) begin
        if (alloc_fire && alloc_line == line_idx_t'(line)) begin
          seen_write[line]  <= '0;
          seen_snoop[line]  <= '0;
          seen_memory[line] <= '0;
        end

        // DAT in beat
        if (in_accept && !in_snoop && in_line == line_idx_t'(line)) begin
          if (in_complete) begin
            seen_write[line] <= 2'b00;
          end else begin
            seen_write[line][in_data_id] <= 1'b1;
          end
          write_hdr[line].resp <= in_resp;
          if (seen_write[line] == 2'b00) begin
            write_hdr[line].pass_dirty <= in_pass_dirty;
          end else begin
            write_hdr[line].pass_dirty <= write_hdr[line].pass_dirty | in_pass_dirty;
          end
        end
        if (in_accept && in_snoop && in_line == line_idx_t'(line)) begin
          if (in_complete) begin
            seen_snoop[line] <= 2'b00;
          end else begin
            seen_snoop[line][in_data_id] <= 1'b1;
          end
          snoop_hdr[line].resp   <= in_resp;
          snoop_hdr[line].src_id <= in_src_id;
          if (seen_snoop[line] == 2'b00) begin
            snoop_hdr[line].pass_dirty <= in_pass_dirty;
            snoop_hdr[line].fwded      <= in_fwded;
          end else begin
            snoop_hdr[line].pass_dirty <= snoop_hdr[line].pass_dirty | in_pass_dirty;
            snoop_hdr[line].fwded      <= snoop_hdr[line].fwded | in_fwded;
          end
        end

        // Memory beat, keeping the worse error of the two beats
        if (r_to_buffer && r_line == line_idx_t'(line)) begin
          if (r_complete) begin
            seen_memory[line] <= 2'b00;
          end else begin
            seen_memory[line][r_data_id] <= 1'b1;
          end
          if (seen_memory[line] == 2'b00 || r_err > memory_err[line]) begin
            memory_err[line] <= r_err;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Event arbitration
  // ==========================================================================

  always_comb begin
    event_request = '0;
    for (int line = 0; line < NUM_DATBUF; line++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        event_request[kind*NUM_DATBUF+line] = line_event[line][kind];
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

  // Registered event pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q  <= 1'b0;
      event_q        <= '0;
      event_src_id_q <= '0;
    end else begin
      event_valid_q <= event_grant_valid;
      if (event_grant_valid) begin
        event_q.agent  <= line_owner[event_line];
        event_q.kind   <= dat_evt_e'(event_kind);
        event_src_id_q <= snoop_hdr[event_line].src_id;
        unique case (event_kind)
          KindW'(KindWrite): begin
            event_q.resp       <= write_hdr[event_line].resp;
            event_q.pass_dirty <= write_hdr[event_line].pass_dirty;
            event_q.fwded      <= 1'b0;
            event_q.err        <= ERR_OK;
          end
          KindW'(KindSnoop): begin
            event_q.resp       <= snoop_hdr[event_line].resp;
            event_q.pass_dirty <= snoop_hdr[event_line].pass_dirty;
            event_q.fwded      <= snoop_hdr[event_line].fwded;
            event_q.err        <= ERR_OK;
          end
          default: begin
            event_q.resp       <= ST_I;
            event_q.pass_dirty <= 1'b0;
            event_q.fwded      <= 1'b0;
            event_q.err        <= memory_err[event_line];
          end
        endcase
      end
    end
  end

  assign dat_trk_evt_valid  = event_valid_q;
  assign dat_trk_evt        = event_q;
  assign dat_snp_evt_src_id = event_src_id_q;

endmodule
