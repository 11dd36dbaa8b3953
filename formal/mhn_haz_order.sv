// ============================================================================
// mhn_haz_order.sv : Proof harness of same-line order in mhn_haz
// ============================================================================

module mhn_haz_order
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int LINE_KEEP_W = 1
) (
    input logic clk,

    // Free inputs, new in every cycle
    input logic                        arrive_valid,
    input trk_idx_t                    arrive_trk,
    input logic      [LINE_KEEP_W-1:0] arrive_key,
    input logic      [    NUM_TRK-1:0] release_offer,
    input logic                        start_valid,
    input binv_idx_t                   start_slot,
    input logic      [LINE_KEEP_W-1:0] start_key,
    input logic                        clear_valid,
    input binv_idx_t                   clear_slot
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

  // Lines differ in their low bits only, so that arrivals collide often
  line_t                  arrive_line;
  line_t                  start_line;
  logic                   haz_trk_chained;
  logic     [NUM_TRK-1:0] haz_trk_woken;
  logic     [NUM_TRK-1:0] trk_haz_release;
  logic                   arrive;
  logic                   start;
  logic                   clear;
  logic     [NUM_TRK-1:0] unused_tail;
  trk_idx_t               unused_next       [ NUM_TRK];
  logic                   unused_ack_append;
  ack_idx_t               unused_ack_entry;
  trk_idx_t               unused_ack_trk;
  line_t                  haz_trk_line      [ NUM_TRK];
  line_t                  haz_binv_line     [NUM_BINV];
  line_t                  ack_line          [ NUM_ACK];

  assign arrive_line = line_t'(arrive_key);
  assign start_line  = line_t'(start_key);

  always_comb begin
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      ack_line[entry] = '0;
    end
  end

  mhn_haz u_haz (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_haz_arrive_valid  (arrive),
      .trk_haz_arrive_trk    (arrive_trk),
      .trk_haz_arrive_line   (arrive_line),
      .haz_trk_chained       (haz_trk_chained),
      .binv_haz_start_valid  (start),
      .binv_haz_start_slot   (start_slot),
      .binv_haz_start_line   (start_line),
      .binv_haz_clear_valid  (clear),
      .binv_haz_clear_slot   (clear_slot),
      .trk_haz_release       (trk_haz_release),
      .haz_trk_woken         (haz_trk_woken),
      .trk_haz_handover      ('0),
      .trk_haz_handover_entry('0),
      .haz_trk_tail          (unused_tail),
      .haz_trk_next          (unused_next),
      .ack_haz_line          (ack_line),
      .ack_haz_tail          ('0),
      .ack_haz_woken         ('0),
      .haz_ack_append_valid  (unused_ack_append),
      .haz_ack_append_entry  (unused_ack_entry),
      .haz_ack_append_trk    (unused_ack_trk),
      .haz_trk_line          (haz_trk_line),
      .haz_binv_line         (haz_binv_line)
  );

  // ==========================================================================
  // Abstract trackers and slots
  // ==========================================================================

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'h0,
    PHASE_WAITING = 2'h1,
    PHASE_HEAD    = 2'h2
  } phase_e;

  phase_e                phase           [ NUM_TRK];
  line_t                 line            [ NUM_TRK];
  logic   [ NUM_TRK-1:0] older           [ NUM_TRK];
  logic   [NUM_BINV-1:0] slot_busy;
  line_t                 slot_line       [NUM_BINV];

  // A free tracker arrives, a head completes, a free slot starts and a busy
  // slot clears. A slot starts on a line that no busy slot holds, because
  // the entry it drains is no longer a candidate.
  logic                  start_line_busy;

  always_comb begin
    start_line_busy = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_busy[slot] && (slot_line[slot] == start_line)) begin
        start_line_busy = 1'b1;
      end
    end
  end

  assign arrive = rst_n && arrive_valid && (phase[arrive_trk] == PHASE_IDLE);
  assign start = rst_n && start_valid && !slot_busy[start_slot] && !start_line_busy;
  assign clear  = rst_n && clear_valid && slot_busy[clear_slot] &&
      !(start && (start_slot == clear_slot));

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      trk_haz_release[trk] = rst_n && release_offer[trk] && (phase[trk] == PHASE_HEAD);
    end
  end

  logic [NUM_TRK-1:0] begins;

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      begins[trk] = haz_trk_woken[trk] ||
          (arrive && (arrive_trk == trk_idx_t'(trk)) && !haz_trk_chained);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        phase[trk] <= PHASE_IDLE;
        line[trk]  <= '0;
        older[trk] <= '0;
      end
      slot_busy <= '0;
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        slot_line[slot] <= '0;
      end
    end else begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (trk_haz_release[trk]) begin
          phase[trk] <= PHASE_IDLE;
        end
        if (haz_trk_woken[trk]) begin
          phase[trk] <= PHASE_HEAD;
        end
      end
      if (arrive) begin
        phase[arrive_trk] <= haz_trk_chained ? PHASE_WAITING : PHASE_HEAD;
        line[arrive_trk]  <= arrive_line;
        for (int trk = 0; trk < NUM_TRK; trk++) begin
          older[trk][arrive_trk] <= (phase[trk] != PHASE_IDLE) && !trk_haz_release[trk];
          older[arrive_trk][trk] <= 1'b0;
        end
      end
      if (clear) begin
        slot_busy[clear_slot] <= 1'b0;
      end
      if (start) begin
        slot_busy[start_slot] <= 1'b1;
        slot_line[start_slot] <= start_line;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Only a waiting tracker is woken
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (haz_trk_woken[trk]) begin
          assert (phase[trk] == PHASE_WAITING);
        end
      end
    end
  end

  // A tracker begins its lookup with no other head on its line and no
  // earlier arrival of its line still waiting. For an arrival, every active
  // tracker is earlier.
  logic  [NUM_TRK-1:0] arriving;
  line_t               begin_line[NUM_TRK];

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      arriving[trk]   = arrive && (arrive_trk == trk_idx_t'(trk));
      begin_line[trk] = arriving[trk] ? arrive_line : line[trk];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        for (int other = 0; other < NUM_TRK; other++) begin
          if (begins[trk] && (other != trk) && (line[other] == begin_line[trk])) begin
            assert (!((phase[other] == PHASE_HEAD) && !trk_haz_release[other]));
            assert (!((phase[other] == PHASE_WAITING) &&
                                        (older[other][trk] || arriving[trk]) &&
                                        !haz_trk_woken[other]));
          end
        end
      end
    end
  end

  // A waiting tracker always has a holder of its line ahead of it: a head,
  // a busy slot or an earlier waiting arrival. Otherwise its wake-up is lost.
  logic [NUM_TRK-1:0] held;

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      held[trk] = 1'b0;
      for (int other = 0; other < NUM_TRK; other++) begin
        if ((other != trk) && (line[other] == line[trk]) &&
            ((phase[other] == PHASE_HEAD) ||
             ((phase[other] == PHASE_WAITING) && older[other][trk]))) begin
          held[trk] = 1'b1;
        end
      end
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && (slot_line[slot] == line[trk])) begin
          held[trk] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (phase[trk] == PHASE_WAITING) begin
          assert (held[trk]);
        end
      end
    end
  end

  // ==========================================================================
  // Chain invariants, which make the order properties inductive
  // ==========================================================================

  // Every waiting tracker is the successor of a tracker or a slot
  logic [NUM_TRK-1:0] has_predecessor;

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      has_predecessor[trk] = 1'b0;
      for (int other = 0; other < NUM_TRK; other++) begin
        if ((phase[other] != PHASE_IDLE) && !u_haz.entry_tail[other] &&
            (u_haz.entry_next[other] == trk_idx_t'(trk))) begin
          has_predecessor[trk] = 1'b1;
        end
      end
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && !u_haz.slot_tail[slot] &&
            (u_haz.slot_next[slot] == trk_idx_t'(trk))) begin
          has_predecessor[trk] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (phase[trk] == PHASE_WAITING) begin
          assert (has_predecessor[trk]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        assert (line[trk] == line_t'(line[trk][LINE_KEEP_W-1:0]));
        assert ((phase[trk] == PHASE_IDLE) || (phase[trk] == PHASE_WAITING) ||
                (phase[trk] == PHASE_HEAD));
        assert (u_haz.entry_valid[trk] == (phase[trk] != PHASE_IDLE));
        assert (!older[trk][trk]);
        if (phase[trk] != PHASE_IDLE) begin
          assert (u_haz.entry_line[trk] == line[trk]);
        end
        if ((phase[trk] != PHASE_IDLE) && !u_haz.entry_tail[trk]) begin
          assert (phase[u_haz.entry_next[trk]] == PHASE_WAITING);
          assert (line[u_haz.entry_next[trk]] == line[trk]);
          assert (older[trk][u_haz.entry_next[trk]]);
        end
        for (int other = 0; other < NUM_TRK; other++) begin
          if ((phase[trk] != PHASE_IDLE) && (phase[other] != PHASE_IDLE) && (other != trk)) begin
            assert (!(older[trk][other] && older[other][trk]));
            assert (older[trk][other] || older[other][trk]);
            for (int third = 0; third < NUM_TRK; third++) begin
              if ((phase[third] != PHASE_IDLE) && older[trk][other] && older[other][third]) begin
                assert (older[trk][third]);
              end
            end
            if (line[other] == line[trk]) begin
              // The tail is the latest arrival of its line
              if (u_haz.entry_tail[trk]) begin
                assert (older[other][trk]);
              end
              // Successors are distinct
              if (!u_haz.entry_tail[trk] && !u_haz.entry_tail[other]) begin
                assert (u_haz.entry_next[trk] != u_haz.entry_next[other]);
              end
            end
          end
        end
      end
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        assert (slot_line[slot] == line_t'(slot_line[slot][LINE_KEEP_W-1:0]));
        assert (u_haz.slot_valid[slot] == slot_busy[slot]);
        for (int other = 0; other < NUM_BINV; other++) begin
          if ((other != slot) && slot_busy[slot] && slot_busy[other]) begin
            assert (slot_line[other] != slot_line[slot]);
          end
        end
        if (slot_busy[slot]) begin
          assert (u_haz.slot_line[slot] == slot_line[slot]);
        end
        if (slot_busy[slot] && !u_haz.slot_tail[slot]) begin
          assert (phase[u_haz.slot_next[slot]] == PHASE_WAITING);
          assert (line[u_haz.slot_next[slot]] == slot_line[slot]);
          for (int trk = 0; trk < NUM_TRK; trk++) begin
            if ((phase[trk] != PHASE_IDLE) && (line[trk] == slot_line[slot]) &&
                (trk_idx_t'(trk) != u_haz.slot_next[slot])) begin
              assert (older[u_haz.slot_next[slot]][trk]);
            end
            if ((phase[trk] != PHASE_IDLE) && !u_haz.entry_tail[trk]) begin
              assert (u_haz.entry_next[trk] != u_haz.slot_next[slot]);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_woken : cover (haz_trk_woken != '0);
      c_slot_chain : cover (clear && (haz_trk_woken != '0));
    end
  end

endmodule
