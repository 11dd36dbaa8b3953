// ============================================================================
// mhn_haz.sv : Same-line chains of trackers, binv slots and CompAck entries
// ============================================================================

module mhn_haz
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrival in I1
    input  logic     trk_haz_arrive_valid,
    input  trk_idx_t trk_haz_arrive_trk,
    input  line_t    trk_haz_arrive_line,
    output logic     haz_trk_chained,

    // Back-invalidation start in D3 and its CLEARED response
    input logic      binv_haz_start_valid,
    input binv_idx_t binv_haz_start_slot,
    input line_t     binv_haz_start_line,
    input logic      binv_haz_clear_valid,
    input binv_idx_t binv_haz_clear_slot,

    // Completion and wake-up
    input  logic [NUM_TRK-1:0] trk_haz_release,
    output logic [NUM_TRK-1:0] haz_trk_woken,

    // Hand-over of a tracker's chain position to a CompAck entry
    input  logic     [NUM_TRK-1:0] trk_haz_handover,
    input  ack_idx_t               trk_haz_handover_entry,
    output logic     [NUM_TRK-1:0] haz_trk_tail,
    output trk_idx_t               haz_trk_next          [NUM_TRK],

    // CompAck entries as chain heads
    input  line_t                  ack_haz_line        [NUM_ACK],
    input  logic     [NUM_ACK-1:0] ack_haz_tail,
    input  logic     [NUM_TRK-1:0] ack_haz_woken,
    output logic                   haz_ack_append_valid,
    output ack_idx_t               haz_ack_append_entry,
    output trk_idx_t               haz_ack_append_trk,

    // Line of every tracker and slot
    output line_t haz_trk_line [ NUM_TRK],
    output line_t haz_binv_line[NUM_BINV]
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic     [ NUM_TRK-1:0] entry_valid;
  logic     [ NUM_TRK-1:0] entry_tail;
  trk_idx_t                entry_next       [ NUM_TRK];
  line_t                   entry_line       [ NUM_TRK];
  logic     [ NUM_TRK-1:0] tail_match;
  logic     [ NUM_ACK-1:0] ack_match;
  logic                    to_handover;
  ack_idx_t                ack_match_entry;

  logic     [NUM_BINV-1:0] slot_valid;
  logic     [NUM_BINV-1:0] slot_tail;
  trk_idx_t                slot_next        [NUM_BINV];
  line_t                   slot_line        [NUM_BINV];
  logic     [NUM_BINV-1:0] slot_clear;
  logic     [NUM_BINV-1:0] slot_match;
  logic                    start_match;
  logic                    trk_chain_found;
  logic                    slot_chain_found;

  assign haz_trk_line  = entry_line;
  assign haz_binv_line = slot_line;
  assign haz_trk_tail  = entry_tail;
  assign haz_trk_next  = entry_next;

  always_comb begin
    slot_clear = '0;
    slot_clear[binv_haz_clear_slot] = binv_haz_clear_valid;
  end

  // ==========================================================================
  // Line search
  // ==========================================================================

  // Only tails are compared, so at most one tracker entry matches. A tail
  // that completes in this cycle is left out: the arrival then finds no
  // chain and becomes head, instead of waiting behind an entry that leaves.
  always_comb begin
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      tail_match[entry] = entry_valid[entry] && entry_tail[entry] && !trk_haz_release[entry] &&
          (entry_line[entry] == trk_haz_arrive_line);
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_match[slot] = slot_valid[slot] && slot_tail[slot] && !slot_clear[slot] &&
          (slot_line[slot] == trk_haz_arrive_line);
    end
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      ack_match[entry] = ack_haz_tail[entry] && (ack_haz_line[entry] == trk_haz_arrive_line);
    end
  end

  // A tracker that hands over in this cycle keeps its line through the entry,
  // so an arrival at its tail joins the entry instead
  assign to_handover = |(tail_match & trk_haz_handover);

  always_comb begin
    ack_match_entry = trk_haz_handover_entry;
    for (int entry = 0; entry < NUM_ACK; entry++) begin
      if (ack_match[entry]) ack_match_entry = ack_idx_t'(entry);
    end
  end

  assign haz_ack_append_valid = trk_haz_arrive_valid && (to_handover || (|ack_match));
  assign haz_ack_append_entry = ack_match_entry;
  assign haz_ack_append_trk = trk_haz_arrive_trk;

  // A slot started in this cycle counts as already held, so the arrival does
  // not look up a line that D3 has just marked draining
  assign start_match = binv_haz_start_valid && (binv_haz_start_line == trk_haz_arrive_line);

  // A line that a tracker holds keeps its own order, and a slot of the same
  // line gets no successors
  assign trk_chain_found = (|tail_match) || (|ack_match);
  assign slot_chain_found = !trk_chain_found && ((|slot_match) || start_match);
  assign haz_trk_chained = trk_haz_arrive_valid && (trk_chain_found || slot_chain_found);

  // ==========================================================================
  // Successor wake-up
  // ==========================================================================

  always_comb begin
    haz_trk_woken = ack_haz_woken;
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      if (trk_haz_release[entry] && entry_valid[entry] && !entry_tail[entry]) begin
        haz_trk_woken[entry_next[entry]] = 1'b1;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_clear[slot] && slot_valid[slot] && !slot_tail[slot]) begin
        haz_trk_woken[slot_next[slot]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tracker entries
  // ==========================================================================

  for (genvar entry = 0; entry < NUM_TRK; entry++) begin : gen_entry
    logic arrive_here;
    logic append_here;

    assign arrive_here = trk_haz_arrive_valid && (trk_haz_arrive_trk == trk_idx_t'(entry));
    assign append_here = trk_haz_arrive_valid && tail_match[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[entry] <= 1'b0;
        entry_tail[entry]  <= 1'b0;
        entry_next[entry]  <= '0;
      end else begin
        if (arrive_here) begin
          entry_valid[entry] <= 1'b1;
          entry_tail[entry]  <= 1'b1;
        end else if (trk_haz_release[entry] || trk_haz_handover[entry]) begin
          entry_valid[entry] <= 1'b0;
        end
        if (append_here && !trk_haz_handover[entry]) begin
          entry_tail[entry] <= 1'b0;
          entry_next[entry] <= trk_haz_arrive_trk;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (arrive_here) begin
        entry_line[entry] <= trk_haz_arrive_line;
      end
    end
  end

  // ==========================================================================
  // Slot entries
  // ==========================================================================

  for (genvar slot = 0; slot < NUM_BINV; slot++) begin : gen_slot
    logic start_here;
    logic append_here;

    assign start_here = binv_haz_start_valid && (binv_haz_start_slot == binv_idx_t'(slot));
    assign append_here = trk_haz_arrive_valid && slot_chain_found &&
        (slot_match[slot] || (start_here && start_match));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid[slot] <= 1'b0;
        slot_tail[slot]  <= 1'b0;
        slot_next[slot]  <= '0;
      end else begin
        if (start_here) begin
          slot_valid[slot] <= 1'b1;
          slot_tail[slot]  <= 1'b1;
        end else if (slot_clear[slot]) begin
          slot_valid[slot] <= 1'b0;
        end
        if (append_here) begin
          slot_tail[slot] <= 1'b0;
          slot_next[slot] <= trk_haz_arrive_trk;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (start_here) begin
        slot_line[slot] <= binv_haz_start_line;
      end
    end
  end

endmodule
