// ============================================================================
// mhn_dat_lines.sv : Buffer line reservation and use counts
// ============================================================================

module mhn_dat_lines
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SEND_COUNT_W  = 2,
    parameter int WRITE_COUNT_W = $clog2(NUM_DATBUF + 1)
) (
    input logic clk,
    input logic rst_n,

    // Trackers
    input  logic                     trk_dat_alloc_valid,
    input  agent_t                   trk_dat_alloc_agent,
    input  buf_kind_t                trk_dat_alloc_kind,
    output logic                     dat_trk_alloc_ready,
    output logic      [DATBUF_W-1:0] dat_trk_alloc_line,
    input  logic                     trk_dat_free_valid,
    input  logic      [DATBUF_W-1:0] trk_dat_free_line,

    // Pending uses of a line
    input logic                  send_push,
    input logic [  DATBUF_W-1:0] send_push_line,
    input logic                  send_push_free,
    input logic                  send_pop,
    input logic [  DATBUF_W-1:0] send_pop_line,
    input logic                  wq_push,
    input logic [  DATBUF_W-1:0] wq_push_line,
    input logic                  wq_pop,
    input logic [  DATBUF_W-1:0] wq_pop_line,
    input logic [NUM_DATBUF-1:0] event_pending_next,

    // Line state
    output logic                          alloc_fire,
    output logic      [   NUM_DATBUF-1:0] line_owned,
    output agent_t                        line_owner [NUM_DATBUF],
    output buf_kind_t [   NUM_DATBUF-1:0] line_kind,
    output logic      [ SEND_COUNT_W-1:0] line_sends [NUM_DATBUF],
    output logic      [WRITE_COUNT_W-1:0] line_writes[NUM_DATBUF],
    output logic      [   NUM_DATBUF-1:0] line_still
);

  typedef logic [DATBUF_W-1:0] line_idx_t;

  logic                         alloc_ready_q;
  line_idx_t                    alloc_line_q;
  line_idx_t                    alloc_line_next;
  logic      [  NUM_DATBUF-1:0] line_owned_next;
  logic      [SEND_COUNT_W-1:0] line_sends_next    [NUM_DATBUF];
  logic      [  NUM_DATBUF-1:0] write_pending;
  logic      [  NUM_DATBUF-1:0] write_pending_next;
  logic      [  NUM_DATBUF-1:0] line_free_next;

  assign dat_trk_alloc_ready = alloc_ready_q;
  assign dat_trk_alloc_line  = alloc_line_q;
  assign alloc_fire          = trk_dat_alloc_valid && alloc_ready_q;

  // ==========================================================================
  // Owner and pending-use counts
  // ==========================================================================

  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      line_owned_next[line] = line_owned[line];
      line_sends_next[line] = line_sends[line];
      write_pending_next[line] = write_pending[line];

      if (alloc_fire && alloc_line_q == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b1;
      end
      if (trk_dat_free_valid && trk_dat_free_line == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b0;
      end
      if (send_push && send_push_free && send_push_line == line_idx_t'(line)) begin
        line_owned_next[line] = 1'b0;
      end

      if (send_push && send_push_line == line_idx_t'(line)) begin
        line_sends_next[line] = line_sends_next[line] + 1'b1;
      end
      if (send_pop && send_pop_line == line_idx_t'(line)) begin
        line_sends_next[line] = line_sends_next[line] - 1'b1;
      end

      if (wq_pop && wq_pop_line == line_idx_t'(line)) begin
        write_pending_next[line] = 1'b0;
      end
      if (wq_push && wq_push_line == line_idx_t'(line)) begin
        write_pending_next[line] = 1'b1;
      end
    end
  end

  // A line holds still for incoming data only while nothing reads it out
  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      line_still[line] = (line_sends[line] == '0) && !write_pending[line];
    end
  end

  // ==========================================================================
  // Free line offer
  // ==========================================================================

  // A line stays out of the free pool until its sends, writes and events are out
  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      line_free_next[line] = !line_owned_next[line] && (line_sends_next[line] == '0) &&
          !write_pending_next[line] && !event_pending_next[line];
    end
  end

  // Lowest free line, offered from a register
  always_comb begin
    alloc_line_next = '0;
    for (int line = NUM_DATBUF - 1; line >= 0; line--) begin
      if (line_free_next[line]) begin
        alloc_line_next = line_idx_t'(line);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_owned    <= '0;
      line_kind     <= '0;
      write_pending <= '0;
      alloc_ready_q <= 1'b0;
      alloc_line_q  <= '0;
      for (int line = 0; line < NUM_DATBUF; line++) begin
        line_sends[line] <= '0;
        line_owner[line] <= '0;
      end
    end else begin
      line_owned    <= line_owned_next;
      write_pending <= write_pending_next;
      alloc_ready_q <= |line_free_next;
      alloc_line_q  <= alloc_line_next;
      for (int line = 0; line < NUM_DATBUF; line++) begin
        line_sends[line] <= line_sends_next[line];
        if (alloc_fire && alloc_line_q == line_idx_t'(line)) begin
          line_owner[line] <= trk_dat_alloc_agent;
          line_kind[line]  <= trk_dat_alloc_kind;
        end
      end
    end
  end

  // Write counts for the bound checker. A line has at most one memory write
  // entered, because its tracker enters the write once and the line is not
  // reserved again until the write is out.
  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      line_writes[line] = WRITE_COUNT_W'(write_pending[line]);
    end
  end

endmodule
