// ============================================================================
// mhn_vic_perf.sv : Victim directory occupancy and refill monitor
// ============================================================================

module mhn_vic_perf
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input vic_entry_t                   entry_q          [NUM_VIC],
    input logic          [ NUM_VIC-1:0] locked_entries_d2,
    input logic                         advance_d2,
    input set_idx_t                     set_d2,
    input logic                         valid_d3,
    input dir_stage_op_t                op_d3,
    input set_idx_t                     set_d3,
    input logic                         row_write_d3,
    input dir_data_row_t                new_row_d3,
    input vic_match_t                   vic_match_d3,
    input vic_entry_t                   binv_entry_d3,
    input logic                         way_freed,
    input logic                         fill_free,
    input logic                         start_entry,
    input logic                         purge_refill,
    input logic          [NUM_WAYS-1:0] freed_ways,
    input logic                         victim_enable
);

  // ==========================================================================
  // Shadow of valid ways per set
  // ==========================================================================

  localparam int SampleCycles = 10000;

  int unsigned way_count[NUM_SETS];

  function automatic int unsigned valid_ways(dir_data_row_t row);
    int unsigned count;
    count = 0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (row.entries[way].fmt != FMT_INV) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================

  bit                            enabled;
  longint unsigned               cycles;
  longint unsigned               valid_sum;
  longint unsigned               draining_sum;
  longint unsigned               stranded_sum;
  longint unsigned               excess_sum;
  int unsigned                   valid_high;
  int unsigned                   full_cycles;
  int unsigned                   frees;
  int unsigned                   refills;
  int unsigned                   free_none;
  int unsigned                   free_draining;
  int unsigned                   free_locked_d2;
  int unsigned                   free_inserted_ahead;
  int unsigned                   fill_past_entry;
  int unsigned                   purge_missed;
  int unsigned                   binv_starts;
  int unsigned                   binv_stranded;
  int unsigned                   targets_locked_d2;
  int unsigned                   run_index;

  // Lock mask as the D2 choice of the operation now in D3 saw it
  logic            [NUM_VIC-1:0] locked_held;
  logic            [NUM_VIC-1:0] valid_held;

  always_ff @(posedge clk) begin
    if (advance_d2) begin
      locked_held <= locked_entries_d2;
      for (int index = 0; index < NUM_VIC; index++) begin
        valid_held[index] <= (entry_q[index].vstate == VIC_VALID) &&
            (line_set(entry_q[index].line) == set_d2);
      end
    end
  end

  // Victim entries of one set, split by state and by the D2 lock mask
  function automatic void set_entries(input set_idx_t set, output int unsigned valid_count,
                                      output int unsigned draining_count,
                                      output int unsigned locked_count);
    valid_count    = 0;
    draining_count = 0;
    locked_count   = 0;
    for (int index = 0; index < NUM_VIC; index++) begin
      if (line_set(entry_q[index].line) == set) begin
        if (entry_q[index].vstate == VIC_VALID) valid_count++;
        if (entry_q[index].vstate == VIC_DRAINING) draining_count++;
        if ((entry_q[index].vstate == VIC_VALID) && locked_held[index]) locked_count++;
      end
    end
  endfunction

  task automatic clear_counts();
    foreach (way_count[set]) way_count[set] = 0;
    cycles              = 0;
    valid_sum           = 0;
    draining_sum        = 0;
    stranded_sum        = 0;
    excess_sum          = 0;
    valid_high          = 0;
    full_cycles         = 0;
    frees               = 0;
    refills             = 0;
    free_none           = 0;
    free_draining       = 0;
    free_locked_d2      = 0;
    free_inserted_ahead = 0;
    fill_past_entry     = 0;
    purge_missed        = 0;
    binv_starts         = 0;
    binv_stranded       = 0;
    targets_locked_d2   = 0;
  endtask

  function automatic void report();
    if (!enabled || cycles == 0) return;
    $display("[vic] %m run %0d: %0d cycles, VIC_EN %0d", run_index, cycles, victim_enable);
    $display(
        "[vic]   occupancy mean valid %0.1f, draining %0.1f, high %0d, all %0d in use in %0.1f%% of cycles",
        real'(valid_sum) / real'(cycles), real'(draining_sum) / real'(cycles), valid_high, NUM_VIC,
        100.0 * real'(full_cycles) / real'(cycles));
    $display(
        "[vic]   excess of the rows and entries over %0d per set, mean %0.1f; entries in a set with a free way, mean %0.2f",
        NUM_WAYS, real'(excess_sum) / real'(cycles), real'(stranded_sum) / real'(cycles));
    $display(
        "[vic]   ways freed %0d, refilled %0d; not refilled: no entry of the set %0d, only draining entries %0d, entry locked in D2 %0d, entry inserted by the operation ahead %0d",
        frees, refills, free_none, free_draining, free_locked_d2, free_inserted_ahead);
    $display(
        "[vic]   misses that filled a free way while an entry of the set stayed %0d, purges that freed a way and refilled none with an entry present %0d",
        fill_past_entry, purge_missed);
    $display(
        "[vic]   back-invalidations of entries %0d, of them with a free way in the entry's set %0d",
        binv_starts, binv_stranded);
  endfunction

  initial begin
    string test_name;
    enabled   = $value$plusargs("test=%s", test_name) && (test_name.substr(0, 2) == "ovf");
    run_index = 0;
    clear_counts();
  end

  // ==========================================================================
  // Sampling
  // ==========================================================================

  always @(negedge rst_n) begin
    report();
    if (cycles != 0) run_index++;
    clear_counts();
  end

  always @(posedge clk) begin
    if (enabled && rst_n === 1'b1) begin
      int unsigned valid_now;
      int unsigned draining_now;
      int unsigned stranded_now;
      int unsigned excess_now;
      int unsigned set_valid;
      int unsigned set_draining;
      int unsigned set_locked;
      int unsigned per_set[set_idx_t];

      // Occupancy
      per_set.delete();
      valid_now    = 0;
      draining_now = 0;
      stranded_now = 0;
      for (int index = 0; index < NUM_VIC; index++) begin
        if (entry_q[index].vstate != VIC_FREE) begin
          if (per_set.exists(line_set(entry_q[index].line)))
            per_set[line_set(entry_q[index].line)]++;
          else per_set[line_set(entry_q[index].line)] = 1;
          if (entry_q[index].vstate == VIC_VALID) valid_now++;
          else draining_now++;
          if ((entry_q[index].vstate == VIC_VALID) && (way_count[line_set(
                  entry_q[index].line
              )] < NUM_WAYS)) begin
            stranded_now++;
          end
        end
      end
      excess_now = 0;
      foreach (per_set[set]) begin
        if (way_count[set] + per_set[set] > NUM_WAYS) begin
          excess_now += way_count[set] + per_set[set] - NUM_WAYS;
        end
      end
      cycles++;
      valid_sum += valid_now;
      draining_sum += draining_now;
      stranded_sum += stranded_now;
      excess_sum += excess_now;
      if (valid_now + draining_now > valid_high) valid_high = valid_now + draining_now;
      if (valid_now + draining_now == NUM_VIC) full_cycles++;
      if (cycles % SampleCycles == 0) begin
        $display("[vic] %m sample cycle %0d: valid %0d, draining %0d, stranded %0d, excess %0d",
                 cycles, valid_now, draining_now, stranded_now, excess_now);
      end

      // Decisions in D3
      if (valid_d3) begin
        set_entries(set_d3, set_valid, set_draining, set_locked);
        if (way_freed) begin
          frees++;
          if (vic_match_d3.refill_valid) refills++;
          else if (valid_held != '0) free_locked_d2++;
          else if (set_valid != 0) free_inserted_ahead++;
          else if (set_draining != 0) free_draining++;
          else free_none++;
        end
        if (fill_free && set_valid != 0) fill_past_entry++;
        if ((op_d3.op == DIR_OP_PURGE) && (freed_ways != '0) && !purge_refill && set_valid != 0) begin
          purge_missed++;
        end
        if (start_entry) begin
          binv_starts++;
          if (way_count[line_set(binv_entry_d3.line)] < NUM_WAYS) binv_stranded++;
        end
        if (row_write_d3) way_count[set_d3] = valid_ways(new_row_d3);
      end
    end
  end

  final report();

endmodule

bind mhn_dir mhn_vic_perf u_mhn_vic_perf (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_q          (u_vic.entry_q),
    .locked_entries_d2(locked_entries_d2),
    .advance_d2       (advance_d2),
    .set_d2           (set_d2),
    .valid_d3         (valid_d3),
    .op_d3            (op_d3),
    .set_d3           (set_d3),
    .row_write_d3     (row_write_d3),
    .new_row_d3       (new_row_d3),
    .vic_match_d3     (vic_match_d3),
    .binv_entry_d3    (binv_entry_d3),
    .way_freed        (u_update.way_freed),
    .fill_free        (u_update.fill_free),
    .start_entry      (u_update.start_entry),
    .purge_refill     (u_update.purge_refill),
    .freed_ways       (u_update.freed_ways),
    .victim_enable    (victim_enable_q)
);
