// ============================================================================
// mhn_dat_lines_own.sv : Proof harness of data buffer line ownership
// ============================================================================

module mhn_dat_lines_own
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                       alloc_valid,
    input agent_t                     alloc_agent,
    input buf_kind_t                  alloc_kind,
    input logic                       free_valid,
    input logic      [  DATBUF_W-1:0] free_line,
    input logic                       send_push_offer,
    input logic      [  DATBUF_W-1:0] send_push_line,
    input logic                       send_push_free,
    input logic                       send_pop_offer,
    input logic      [  DATBUF_W-1:0] send_pop_line,
    input logic                       wq_push_offer,
    input logic      [  DATBUF_W-1:0] wq_push_line,
    input logic                       wq_pop_offer,
    input logic      [  DATBUF_W-1:0] wq_pop_line,
    input logic      [NUM_DATBUF-1:0] event_pending_next
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  localparam int SEND_COUNT_W = 2;
  localparam int WRITE_COUNT_W = $clog2(NUM_DATBUF + 1);

  typedef logic [DATBUF_W-1:0] line_idx_t;

  logic                          alloc_ready;
  line_idx_t                     alloc_line;
  logic                          alloc_fire;
  logic      [   NUM_DATBUF-1:0] line_owned;
  agent_t                        line_owner  [NUM_DATBUF];
  buf_kind_t [   NUM_DATBUF-1:0] line_kind;
  logic      [ SEND_COUNT_W-1:0] line_sends  [NUM_DATBUF];
  logic      [WRITE_COUNT_W-1:0] line_writes [NUM_DATBUF];
  logic      [   NUM_DATBUF-1:0] line_still;
  logic                          free_fire;
  logic                          send_push;
  logic                          send_pop;
  logic                          wq_push;
  logic                          wq_pop;

  mhn_dat_lines u_lines (
      .clk                (clk),
      .rst_n              (rst_n),
      .trk_dat_alloc_valid(rst_n && alloc_valid),
      .trk_dat_alloc_agent(alloc_agent),
      .trk_dat_alloc_kind (alloc_kind),
      .dat_trk_alloc_ready(alloc_ready),
      .dat_trk_alloc_line (alloc_line),
      .trk_dat_free_valid (free_fire),
      .trk_dat_free_line  (free_line),
      .send_push          (send_push),
      .send_push_line     (send_push_line),
      .send_push_free     (send_push_free),
      .send_pop           (send_pop),
      .send_pop_line      (send_pop_line),
      .wq_push            (wq_push),
      .wq_push_line       (wq_push_line),
      .wq_pop             (wq_pop),
      .wq_pop_line        (wq_pop_line),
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
  // Owners as the trackers see them
  // ==========================================================================

  // A reservation belongs to its owner until the owner gives it up, directly
  // or with its last send. The owner sends a line at most three times at
  // once and enters at most one memory write per reservation.
  logic      [NUM_DATBUF-1:0] owned;
  buf_kind_t [NUM_DATBUF-1:0] kind;
  logic      [NUM_DATBUF-1:0] wrote;
  logic      [           1:0] sends   [NUM_DATBUF];
  logic      [NUM_DATBUF-1:0] writing;

  assign free_fire = rst_n && free_valid && owned[free_line] &&
      !(alloc_fire && (alloc_line == free_line));
  assign send_push = rst_n && send_push_offer && owned[send_push_line] &&
      (sends[send_push_line] != 2'h3) && !(free_fire && (free_line == send_push_line));
  assign send_pop = rst_n && send_pop_offer && (sends[send_pop_line] != '0) &&
      !(send_push && (send_push_line == send_pop_line));
  assign wq_push = rst_n && wq_push_offer && owned[wq_push_line] && !wrote[wq_push_line];
  assign wq_pop = rst_n && wq_pop_offer && writing[wq_pop_line] &&
      !(wq_push && (wq_push_line == wq_pop_line));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned   <= '0;
      kind    <= '0;
      wrote   <= '0;
      writing <= '0;
      for (int line = 0; line < NUM_DATBUF; line++) begin
        sends[line] <= '0;
      end
    end else begin
      for (int line = 0; line < NUM_DATBUF; line++) begin
        if (free_fire && (free_line == line_idx_t'(line))) begin
          owned[line] <= 1'b0;
        end
        if (send_push && send_push_free && (send_push_line == line_idx_t'(line))) begin
          owned[line] <= 1'b0;
        end
        if (alloc_fire && (alloc_line == line_idx_t'(line))) begin
          owned[line] <= 1'b1;
          kind[line]  <= alloc_kind;
          wrote[line] <= 1'b0;
        end
        if (wq_push && (wq_push_line == line_idx_t'(line))) begin
          wrote[line]   <= 1'b1;
          writing[line] <= 1'b1;
        end
        if (wq_pop && (wq_pop_line == line_idx_t'(line))) begin
          writing[line] <= 1'b0;
        end
        sends[line] <= sends[line] + 2'((send_push && (send_push_line == line_idx_t'(line)))) -
            2'((send_pop && (send_pop_line == line_idx_t'(line))));
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // A reserved line goes to one owner at a time, and only once its sends and
  // its memory write are out
  always_ff @(posedge clk) begin
    if (rst_n && alloc_fire) begin
      a_alloc_unowned : assert (!owned[alloc_line]);
      a_alloc_idle : assert ((sends[alloc_line] == '0) && !writing[alloc_line]);
    end
  end

  // One memory write per buffer line at a time
  always_ff @(posedge clk) begin
    if (rst_n && wq_push) begin
      a_one_write : assert (!writing[wq_push_line]);
    end
  end

  // The unit's own record agrees with the owners, so no line is lost, and an
  // owned line keeps the kind it was reserved for
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_owned_match : assert (line_owned == owned);
      for (int line = 0; line < NUM_DATBUF; line++) begin
        assert (!owned[line] || (line_kind[line] == kind[line]));
        assert (!writing[line] || wrote[line]);
        assert (line_sends[line] == sends[line]);
        assert ((line_writes[line] != '0) == writing[line]);
      end
    end
  end

  // No leak: while a line is idle and no event was due on it in the cycle
  // before, the unit offers a line
  logic [NUM_DATBUF-1:0] idle;
  logic [NUM_DATBUF-1:0] quiet_q;

  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      idle[line] = !owned[line] && (sends[line] == '0) && !writing[line];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= ~event_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && ((quiet_q & idle) != '0)) begin
      a_no_leak : assert (alloc_ready);
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_all_owned : cover (owned == '1);
      c_reuse : cover (alloc_fire && wrote[alloc_line]);
    end
  end

endmodule
