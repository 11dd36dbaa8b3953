// ============================================================================
// mhn_haz_prop.sv : Same-line order properties of the hazard chains
// ============================================================================

module mhn_haz_prop
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_haz_arrive_valid,
    input trk_idx_t                trk_haz_arrive_trk,
    input line_t                   trk_haz_arrive_line,
    input logic                    haz_trk_chained,
    input logic                    binv_haz_start_valid,
    input binv_idx_t               binv_haz_start_slot,
    input line_t                   binv_haz_start_line,
    input logic                    binv_haz_clear_valid,
    input binv_idx_t               binv_haz_clear_slot,
    input logic      [NUM_TRK-1:0] trk_haz_release,
    input logic      [NUM_TRK-1:0] haz_trk_woken,
    input logic      [NUM_TRK-1:0] trk_haz_handover,
    input line_t                   ack_haz_line        [NUM_ACK]
);

  // ==========================================================================
  // Model of the chains
  // ==========================================================================

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'h0,
    PHASE_WAITING = 2'h1,
    PHASE_HEAD    = 2'h2
  } phase_e;

  phase_e                phase     [ NUM_TRK];
  line_t                 line      [ NUM_TRK];
  logic   [ NUM_TRK-1:0] older     [ NUM_TRK];
  logic   [NUM_BINV-1:0] slot_busy;
  line_t                 slot_line [NUM_BINV];
  logic   [ NUM_TRK-1:0] arriving;
  logic   [ NUM_TRK-1:0] begins;
  line_t                 begin_line[ NUM_TRK];

  always_comb begin
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      arriving[trk]   = trk_haz_arrive_valid && (trk_haz_arrive_trk == trk_idx_t'(trk));
      begins[trk]     = haz_trk_woken[trk] || (arriving[trk] && !haz_trk_chained);
      begin_line[trk] = arriving[trk] ? trk_haz_arrive_line : line[trk];
    end
  end

  // A tracker that hands over leaves its chain position to a CompAck entry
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
        if (trk_haz_release[trk] || trk_haz_handover[trk]) begin
          phase[trk] <= PHASE_IDLE;
        end
        if (haz_trk_woken[trk]) begin
          phase[trk] <= PHASE_HEAD;
        end
      end
      if (trk_haz_arrive_valid) begin
        phase[trk_haz_arrive_trk] <= haz_trk_chained ? PHASE_WAITING : PHASE_HEAD;
        line[trk_haz_arrive_trk]  <= trk_haz_arrive_line;
        for (int trk = 0; trk < NUM_TRK; trk++) begin
          older[trk][trk_haz_arrive_trk] <= (phase[trk] != PHASE_IDLE) &&
              !trk_haz_release[trk] && !trk_haz_handover[trk];
          older[trk_haz_arrive_trk][trk] <= 1'b0;
        end
      end
      if (binv_haz_clear_valid) begin
        slot_busy[binv_haz_clear_slot] <= 1'b0;
      end
      if (binv_haz_start_valid) begin
        slot_busy[binv_haz_start_slot] <= 1'b1;
        slot_line[binv_haz_start_slot] <= binv_haz_start_line;
      end
    end
  end

  // ==========================================================================
  // Order
  // ==========================================================================

  // A tracker begins its lookup only from a wait, with no other head on its
  // line and no earlier arrival of its line still waiting
  logic woken_not_waiting;
  logic second_head;
  logic order_broken;

  always_comb begin
    woken_not_waiting = 1'b0;
    second_head       = 1'b0;
    order_broken      = 1'b0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (haz_trk_woken[trk] && (phase[trk] != PHASE_WAITING)) begin
        woken_not_waiting = 1'b1;
      end
      for (int other = 0; other < NUM_TRK; other++) begin
        if (begins[trk] && (other != trk) && (line[other] == begin_line[trk])) begin
          if ((phase[other] == PHASE_HEAD) && !trk_haz_release[other] &&
              !trk_haz_handover[other]) begin
            second_head = 1'b1;
          end
          if ((phase[other] == PHASE_WAITING) && (older[other][trk] || arriving[trk]) &&
              !haz_trk_woken[other]) begin
            order_broken = 1'b1;
          end
        end
      end
    end
  end

  a_woken_waiting :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !woken_not_waiting);
  a_single_head :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !second_head);
  a_arrival_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !order_broken);

  // A waiting tracker has a holder of its line ahead of it: a head, a busy
  // slot, an earlier waiting arrival or a CompAck entry of that line
  logic stranded;

  always_comb begin
    logic held;
    stranded = 1'b0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      held = 1'b0;
      for (int other = 0; other < NUM_TRK; other++) begin
        if ((other != trk) && (line[other] == line[trk]) &&
            ((phase[other] == PHASE_HEAD) ||
             ((phase[other] == PHASE_WAITING) && older[other][trk]))) begin
          held = 1'b1;
        end
      end
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && (slot_line[slot] == line[trk])) begin
          held = 1'b1;
        end
      end
      for (int entry = 0; entry < NUM_ACK; entry++) begin
        if (ack_haz_line[entry] == line[trk]) begin
          held = 1'b1;
        end
      end
      if ((phase[trk] == PHASE_WAITING) && !held) begin
        stranded = 1'b1;
      end
    end
  end

  a_no_lost_wake :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !stranded);

endmodule

bind mhn_haz mhn_haz_prop u_mhn_haz_prop (.*);
