// ============================================================================
// mhn_haz.sv : Same-line chains of the trackers
// ============================================================================

module mhn_haz
  import mhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrival in I1
    input  logic     trk_haz_arrive_valid,
    input  trk_idx_t trk_haz_arrive_trk,
    input  line_t    trk_haz_arrive_line,
    output logic     haz_trk_chained,

    // Completion and wake-up
    input  logic [NUM_TRK-1:0] trk_haz_release,
    output logic [NUM_TRK-1:0] haz_trk_woken,

    // Line of every tracker
    output line_t haz_trk_line[NUM_TRK]
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic     [NUM_TRK-1:0] entry_valid;
  logic     [NUM_TRK-1:0] entry_tail;
  trk_idx_t               entry_next  [NUM_TRK];
  line_t                  entry_line  [NUM_TRK];
  logic     [NUM_TRK-1:0] tail_match;

  assign haz_trk_line = entry_line;

  // ==========================================================================
  // Line search
  // ==========================================================================

  // Only tails are compared, so at most one entry matches. A tail that
  // completes in this cycle is left out: the arrival then finds no chain and
  // becomes head, instead of waiting behind a tracker that is leaving.
  // Back-invalidation pins, when added, are searched beside this vector, and
  // a tracker tail match takes precedence over a pin of the same line.
  always_comb begin
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      tail_match[entry] = entry_valid[entry] && entry_tail[entry] && !trk_haz_release[entry] &&
          (entry_line[entry] == trk_haz_arrive_line);
    end
  end

  assign haz_trk_chained = trk_haz_arrive_valid && (|tail_match);

  // ==========================================================================
  // Successor wake-up
  // ==========================================================================

  always_comb begin
    haz_trk_woken = '0;
    for (int entry = 0; entry < NUM_TRK; entry++) begin
      if (trk_haz_release[entry] && entry_valid[entry] && !entry_tail[entry]) begin
        haz_trk_woken[entry_next[entry]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entry update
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
        end else if (trk_haz_release[entry]) begin
          entry_valid[entry] <= 1'b0;
        end
        if (append_here) begin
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

endmodule
