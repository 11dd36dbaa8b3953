// ============================================================================
// mhn_dir_retire.sv : Uncorrectable entry report and retire table
// ============================================================================

module mhn_dir_retire
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uncorrectable ways of one row, from D3
    input logic                    report_valid,
    input set_idx_t                report_set,
    input logic     [NUM_WAYS-1:0] report_ways,

    // Lookup in D1
    input  set_idx_t                lookup_set,
    output logic     [NUM_WAYS-1:0] retired_ways,

    output logic         busy,
    output logic         lost_valid,
    output dir_ecc_log_t lost,
    output logic         dir_csr_ecc_valid,
    output dir_ecc_log_t dir_csr_ecc,

    // Retire table, read and freed through the registers
    output retire_mask_t dir_csr_retire_valid,
    output dir_ecc_log_t dir_csr_retire      [NUM_RETIRE],
    output logic         dir_csr_retire_ovf,
    input  retire_mask_t csr_dir_retire_free
);

  localparam int RetireW = $clog2(NUM_RETIRE);

  // ==========================================================================
  // Report slots
  // ==========================================================================

  // A second pass stops new operations, but up to three rows behind it
  // were accepted before, and each can carry uncorrectable entries too
  localparam int QueueDepth = 3;

  logic                      active_valid;
  set_idx_t                  active_set;
  logic     [  NUM_WAYS-1:0] active_ways;
  logic                      queued_valid;
  set_idx_t                  queued_set;
  logic     [  NUM_WAYS-1:0] queued_ways;
  logic                      queue_push;
  logic                      queue_push_ready;
  logic                      queue_pop;
  logic                      active_take;

  logic     [QueueDepth-1:0] slot_valid;
  set_idx_t                  slot_set          [QueueDepth];
  logic     [  NUM_WAYS-1:0] slot_ways         [QueueDepth];
  logic     [QueueDepth-1:0] slot_load;

  logic     [  NUM_WAYS-1:0] report_way_onehot;
  logic     [  NUM_WAYS-1:0] lower_ways;
  logic     [     WAY_W-1:0] report_way;
  logic     [  NUM_WAYS-1:0] active_left;
  logic                      active_last;

  // Lowest way first
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      lower_ways[way] = seen;
      seen            = seen | active_ways[way];
    end
  end

  assign report_way_onehot = active_ways & ~lower_ways;

  always_comb begin
    report_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      report_way = report_way | ({WAY_W{report_way_onehot[way]}} & WAY_W'(way));
    end
  end

  assign active_left      = active_ways & ~report_way_onehot;
  assign active_last      = active_valid && (active_left == '0);
  assign active_take      = !active_valid || active_last;

  // A report goes straight to the active slot when nothing waits
  assign queue_pop        = active_take && queued_valid;
  assign queue_push       = report_valid && !(active_take && !queued_valid);

  // Queue in slots that shift down on a pop, filled from the bottom
  assign queued_valid     = slot_valid[0];
  assign queued_set       = slot_set[0];
  assign queued_ways      = slot_ways[0];
  assign queue_push_ready = !slot_valid[QueueDepth-1] || queue_pop;

  // The queue never overflows, which the bound checker asserts from this net
  logic unused_queue;
  assign unused_queue = queue_push_ready;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (queue_pop) begin
        slot_load[slot] = queue_push && (slot == QueueDepth - 1 ? slot_valid[slot] :
            (slot_valid[slot] && !slot_valid[slot+1]));
      end else begin
        slot_load[slot] = queue_push && !slot_valid[slot] && ((slot == 0) || slot_valid[slot-1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (slot_load[slot]) begin
          slot_valid[slot] <= 1'b1;
        end else if (queue_pop) begin
          slot_valid[slot] <= (slot < QueueDepth - 1) ? slot_valid[slot+1] : 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (slot_load[slot]) begin
        slot_set[slot]  <= report_set;
        slot_ways[slot] <= report_ways;
      end else if (queue_pop && (slot < QueueDepth - 1)) begin
        slot_set[slot]  <= slot_set[slot+1];
        slot_ways[slot] <= slot_ways[slot+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid <= 1'b0;
    end else if (active_take) begin
      active_valid <= queued_valid || report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (active_take) begin
      if (queued_valid) begin
        active_set  <= queued_set;
        active_ways <= queued_ways;
      end else if (report_valid) begin
        active_set  <= report_set;
        active_ways <= report_ways;
      end
    end else begin
      active_ways <= active_left;
    end
  end

  // ==========================================================================
  // Lost-entry pulse and report register
  // ==========================================================================

  // The pulse leaves a cycle ahead of the report register, which shortens
  // the time in which a lock holder can complete without seeing it
  assign lost_valid = active_valid;
  assign lost.set   = active_set;
  assign lost.way   = report_way;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_csr_ecc_valid <= 1'b0;
    end else begin
      dir_csr_ecc_valid <= active_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (active_valid) begin
      dir_csr_ecc.set <= active_set;
      dir_csr_ecc.way <= report_way;
    end
  end

  // New lookups wait until the last report is in the retire table
  assign busy = active_valid || queued_valid || dir_csr_ecc_valid;

  // ==========================================================================
  // Retire table
  // ==========================================================================

  retire_mask_t               entry_valid;
  set_idx_t                   entry_set     [NUM_RETIRE];
  logic         [  WAY_W-1:0] entry_way     [NUM_RETIRE];
  retire_mask_t               entry_free;
  retire_mask_t               entry_present;
  logic         [RetireW-1:0] install_index;
  logic                       install;

  for (genvar index = 0; index < NUM_RETIRE; index++) begin : gen_entry
    assign entry_present[index] = entry_valid[index] && (entry_set[index] == dir_csr_ecc.set) &&
        (entry_way[index] == dir_csr_ecc.way);
  end

  assign entry_free = ~entry_valid;

  always_comb begin
    install_index = '0;
    for (int index = NUM_RETIRE - 1; index >= 0; index--) begin
      if (entry_free[index]) begin
        install_index = RetireW'(index);
      end
    end
  end

  // A full table leaves the way in service and reports the overflow. A free
  // in the same cycle counts only from the next report.
  assign install            = dir_csr_ecc_valid && (entry_free != '0) && (entry_present == '0);
  assign dir_csr_retire_ovf = dir_csr_ecc_valid && (entry_free == '0) && (entry_present == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      for (int index = 0; index < NUM_RETIRE; index++) begin
        entry_set[index] <= '0;
        entry_way[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_RETIRE; index++) begin
        if (install && (install_index == RetireW'(index))) begin
          entry_valid[index] <= 1'b1;
          entry_set[index]   <= dir_csr_ecc.set;
          entry_way[index]   <= dir_csr_ecc.way;
        end else if (csr_dir_retire_free[index]) begin
          entry_valid[index] <= 1'b0;
        end
      end
    end
  end

  assign dir_csr_retire_valid = entry_valid;

  for (genvar index = 0; index < NUM_RETIRE; index++) begin : gen_export
    assign dir_csr_retire[index].set = entry_set[index];
    assign dir_csr_retire[index].way = entry_way[index];
  end

  always_comb begin
    retired_ways = '0;
    for (int index = 0; index < NUM_RETIRE; index++) begin
      if (entry_valid[index] && (entry_set[index] == lookup_set)) begin
        retired_ways[entry_way[index]] = 1'b1;
      end
    end
  end

endmodule
