// ============================================================================
// tb_mhn_haz.sv : Chain order and wake-up test of mhn_haz
// ============================================================================

module tb_mhn_haz;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int Lines = 4;
  localparam int RandomCycles = 20000;
  localparam int ResetCycle = 9000;
  localparam int WatchdogLimit = 2000;

  logic                    clk;
  logic                    rst_n;
  logic                    arrive_valid;
  trk_idx_t                arrive_trk;
  line_t                   arrive_line;
  logic                    chained;
  logic      [NUM_TRK-1:0] release_vector;
  logic      [NUM_TRK-1:0] woken;
  line_t                   line_out        [ NUM_TRK];
  logic                    start_valid;
  binv_idx_t               start_slot;
  line_t                   start_line;
  logic                    clear_valid;
  binv_idx_t               clear_slot;
  line_t                   slot_line_out   [NUM_BINV];

  int                      error_count;
  int                      cycle;
  int                      idle_cycles;
  int                      same_cycle_head;
  int                      same_cycle_join;
  int                      arrivals;
  int                      wakes;
  int                      slot_joins;
  int                      start_joins;
  int                      slot_wakes;
  int                      side_slots;

  // Model: trackers of each line in arrival order, front is head. A line
  // may also have a busy slot, which holds the trackers of the line behind
  // it only when they arrived while no tracker held the line.
  int                      chain           [   Lines] [$];
  bit                      busy            [ NUM_TRK];
  line_t                   line_value      [   Lines];
  int                      line_slot       [   Lines];
  bit                      behind_slot     [   Lines];
  int                      slot_of_line    [NUM_BINV];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CompAck entries take part in the chains only inside mhn_trk; the table's
  // own testbench and the top-level tests cover them
  line_t no_ack_line[NUM_ACK];

  initial begin
    foreach (no_ack_line[entry]) no_ack_line[entry] = '0;
  end

  mhn_haz u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_haz_arrive_valid  (arrive_valid),
      .trk_haz_arrive_trk    (arrive_trk),
      .trk_haz_arrive_line   (arrive_line),
      .haz_trk_chained       (chained),
      .trk_haz_release       (release_vector),
      .binv_haz_start_valid  (start_valid),
      .binv_haz_start_slot   (start_slot),
      .binv_haz_start_line   (start_line),
      .binv_haz_clear_valid  (clear_valid),
      .binv_haz_clear_slot   (clear_slot),
      .haz_trk_woken         (woken),
      .trk_haz_handover      ('0),
      .trk_haz_handover_entry('0),
      .haz_trk_tail          (),
      .haz_trk_next          (),
      .ack_haz_line          (no_ack_line),
      .ack_haz_tail          ('0),
      .ack_haz_woken         ('0),
      .haz_ack_append_valid  (),
      .haz_ack_append_entry  (),
      .haz_ack_append_trk    (),
      .haz_trk_line          (line_out),
      .haz_binv_line         (slot_line_out)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic void model_clear();
    for (int line = 0; line < Lines; line++) begin
      chain[line].delete();
      line_slot[line]   = -1;
      behind_slot[line] = 1'b0;
    end
    for (int index = 0; index < NUM_TRK; index++) busy[index] = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) slot_of_line[slot] = -1;
  endfunction

  function automatic int pick_free_slot();
    int choice[$];
    for (int slot = 0; slot < NUM_BINV; slot++) if (slot_of_line[slot] < 0) choice.push_back(slot);
    if (choice.size() == 0) return -1;
    return choice[$urandom_range(choice.size()-1)];
  endfunction

  function automatic int pick_idle();
    int choice;
    int count;
    count = 0;
    for (int index = 0; index < NUM_TRK; index++) if (!busy[index]) count++;
    if (count == 0) return -1;
    choice = $urandom_range(count - 1);
    for (int index = 0; index < NUM_TRK; index++) begin
      if (!busy[index]) begin
        if (choice == 0) return index;
        choice--;
      end
    end
    return -1;
  endfunction

  // Drive one cycle: arrival of tracker arrive_index on line arrive_slot
  // (negative: none), release of the heads of the lines in release_lines, a
  // slot start on line start_on and the clear of the slot of line clear_on.
  // Only a head that is not behind a slot may release.
  task automatic step(int arrive_index, int arrive_slot, bit [Lines-1:0] release_lines,
                      int start_on = -1, int clear_on = -1);
    logic [NUM_TRK-1:0] expected_woken;
    bit                 expected_chained;
    bit                 tail_stays;
    bit                 tail_leaves;
    bit   [  Lines-1:0] releasing;
    int                 head;
    int                 new_slot;
    @(negedge clk);
    releasing = '0;
    for (int line = 0; line < Lines; line++) begin
      releasing[line] = release_lines[line] && chain[line].size() > 0 && !behind_slot[line];
    end
    if (start_on >= 0 && line_slot[start_on] >= 0) start_on = -1;
    new_slot = (start_on >= 0) ? pick_free_slot() : -1;
    if (new_slot < 0) start_on = -1;
    if (clear_on >= 0 && line_slot[clear_on] < 0) clear_on = -1;

    arrive_valid   = (arrive_index >= 0);
    arrive_trk     = (arrive_index >= 0) ? trk_idx_t'(arrive_index) : '0;
    arrive_line    = (arrive_slot >= 0) ? line_value[arrive_slot] : '0;
    start_valid    = (start_on >= 0);
    start_slot     = (start_on >= 0) ? binv_idx_t'(new_slot) : '0;
    start_line     = (start_on >= 0) ? line_value[start_on] : '0;
    clear_valid    = (clear_on >= 0);
    clear_slot     = (clear_on >= 0) ? binv_idx_t'(line_slot[clear_on]) : '0;
    release_vector = '0;
    expected_woken = '0;
    for (int line = 0; line < Lines; line++) begin
      if (releasing[line]) begin
        head = chain[line][0];
        release_vector[head] = 1'b1;
        if (chain[line].size() > 1) expected_woken[chain[line][1]] = 1'b1;
      end
      if (line == clear_on && behind_slot[line]) begin
        expected_woken[chain[line][0]] = 1'b1;
      end
    end

    // A leaving tail is no chain, a tracker tail goes before a slot, and a
    // slot that clears in this cycle takes no successor
    expected_chained = 1'b0;
    if (arrive_index >= 0) begin
      tail_leaves = (chain[arrive_slot].size() == 1) && releasing[arrive_slot];
      tail_stays  = (chain[arrive_slot].size() > 0) && !tail_leaves;
      if (tail_stays) begin
        expected_chained = 1'b1;
      end else if (line_slot[arrive_slot] >= 0 && clear_on != arrive_slot) begin
        expected_chained = 1'b1;
        slot_joins++;
      end else if (start_on == arrive_slot) begin
        expected_chained = 1'b1;
        start_joins++;
      end
      if (tail_leaves && !expected_chained) same_cycle_head++;
      if (chain[arrive_slot].size() > 1 && releasing[arrive_slot]) same_cycle_join++;
    end
    #1;
    if (chained !== expected_chained) begin
      $error("cycle %0d: chained %b, expected %b (tracker %0d line slot %0d)", cycle, chained,
             expected_chained, arrive_index, arrive_slot);
      error_count++;
    end
    if (woken !== expected_woken) begin
      $error("cycle %0d: woken %h, expected %h", cycle, woken, expected_woken);
      error_count++;
    end
    @(posedge clk);
    #1;
    for (int line = 0; line < Lines; line++) begin
      if (releasing[line]) begin
        busy[chain[line][0]] = 1'b0;
        void'(chain[line].pop_front());
        wakes++;
      end
    end
    if (clear_on >= 0) begin
      if (behind_slot[clear_on]) slot_wakes++;
      slot_of_line[line_slot[clear_on]] = -1;
      line_slot[clear_on] = -1;
      behind_slot[clear_on] = 1'b0;
    end
    if (start_on >= 0) begin
      if (chain[start_on].size() > 0) side_slots++;
      line_slot[start_on]    = new_slot;
      slot_of_line[new_slot] = start_on;
    end
    if (arrive_index >= 0) begin
      if (expected_chained && chain[arrive_slot].size() == 0) behind_slot[arrive_slot] = 1'b1;
      chain[arrive_slot].push_back(arrive_index);
      busy[arrive_index] = 1'b1;
      arrivals++;
      if (line_out[arrive_index] !== line_value[arrive_slot]) begin
        $error("cycle %0d: line of tracker %0d is %h", cycle, arrive_index, line_out[arrive_index]);
        error_count++;
      end
    end
    if (start_on >= 0 && slot_line_out[new_slot] !== line_value[start_on]) begin
      $error("cycle %0d: line of slot %0d is %h", cycle, new_slot, slot_line_out[new_slot]);
      error_count++;
    end
    if (arrive_index >= 0 || release_vector != '0 || start_on >= 0 || clear_on >= 0) begin
      idle_cycles = 0;
    end
  endtask

  task automatic quiet();
    @(negedge clk);
    arrive_valid   = 1'b0;
    release_vector = '0;
    start_valid    = 1'b0;
    clear_valid    = 1'b0;
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    idle_cycles++;
    if (idle_cycles > WatchdogLimit)
      $fatal(1, "watchdog: no arrival or release for %0d cycles", WatchdogLimit);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int arrive_index;
    int arrive_slot;
    bit [Lines-1:0] release_lines;
    int release_percent;
    int arrive_percent;
    int start_percent;
    int clear_percent;
    int start_on;
    int clear_on;

    error_count    = 0;
    arrive_valid   = 1'b0;
    arrive_trk     = '0;
    arrive_line    = '0;
    release_vector = '0;
    start_valid    = 1'b0;
    start_slot     = '0;
    start_line     = '0;
    clear_valid    = 1'b0;
    clear_slot     = '0;
    line_value[0]  = line_t'(37'h0_1234_5678);
    line_value[1]  = line_t'(37'h0_1234_5679);
    line_value[2]  = line_t'(37'h1_0000_0000);
    line_value[3]  = line_t'(37'h0_0000_0000);
    model_clear();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Directed: arrival meets a leaving head that is also the tail
    step(5, 0, '0);
    step(9, 0, 4'b0001);
    if (chain[0].size() != 1 || chain[0][0] != 9) begin
      $error("directed: tracker 9 did not become head");
      error_count++;
    end

    // Directed: arrival meets a leaving head that has a successor
    step(12, 0, '0);
    step(2, 0, 4'b0001);
    if (chain[0].size() != 2 || chain[0][0] != 12 || chain[0][1] != 2) begin
      $error("directed: chain of line 0 is wrong after a join at a release");
      error_count++;
    end

    // Directed: two lines released in one cycle wake both successors
    step(3, 1, '0);
    step(4, 1, '0);
    step(-1, -1, 4'b0011);
    step(-1, -1, 4'b0011);
    step(-1, -1, 4'b0011);

    // Directed: a slot on a free line takes the arrival, and its clear wakes it
    step(-1, -1, '0, 2, -1);
    step(20, 2, '0);
    step(21, 2, '0);
    step(-1, -1, 4'b0100);
    step(-1, -1, 4'b0000, -1, 2);
    if (chain[2].size() != 2 || behind_slot[2]) begin
      $error("directed: the chain behind the slot of line 2 is wrong");
      error_count++;
    end
    step(-1, -1, 4'b0100);
    step(-1, -1, 4'b0100);

    // Directed: a slot started on a line that a tracker holds gets no successor
    step(30, 3, '0);
    step(-1, -1, '0, 3, -1);
    step(31, 3, '0);
    if (behind_slot[3]) begin
      $error("directed: an arrival went behind a slot although a tracker holds the line");
      error_count++;
    end
    step(-1, -1, 4'b1000, -1, 3);
    step(-1, -1, 4'b1000);

    // Directed: arrival in the cycle of a start, then in the cycle of the clear
    step(40, 1, '0, 1, -1);
    step(41, 0, '0, 0, -1);
    step(42, 0, '0, -1, 0);
    step(-1, -1, 4'b0000, -1, 1);
    step(-1, -1, '0, 3, -1);
    step(43, 3, '0, -1, 3);
    if (chain[3].size() != 1 || behind_slot[3]) begin
      $error("directed: an arrival in the cycle of a clear did not become head");
      error_count++;
    end
    step(-1, -1, 4'b1000);
    step(-1, -1, 4'b0011);
    step(-1, -1, 4'b0011);
    step(-1, -1, 4'b0011);

    // Random arrivals, completions, starts and clears on a few lines
    arrive_percent  = 50;
    release_percent = 20;
    start_percent   = 10;
    clear_percent   = 10;
    for (int iteration = 0; iteration < RandomCycles; iteration++) begin
      if (iteration % 1000 == 0) begin
        arrive_percent  = $urandom_range(10, 90);
        release_percent = $urandom_range(5, 60);
        start_percent   = $urandom_range(0, 40);
        clear_percent   = $urandom_range(5, 60);
      end
      if (iteration == ResetCycle) begin
        @(negedge clk);
        rst_n = 1'b0;
        arrive_valid = 1'b0;
        release_vector = '0;
        start_valid = 1'b0;
        clear_valid = 1'b0;
        model_clear();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      arrive_index = -1;
      arrive_slot  = -1;
      if ($urandom_range(99) < arrive_percent) begin
        arrive_index = pick_idle();
        if (arrive_index >= 0) arrive_slot = $urandom_range(Lines - 1);
      end
      for (int line = 0; line < Lines; line++) begin
        release_lines[line] = ($urandom_range(99) < release_percent);
      end
      start_on = ($urandom_range(99) < start_percent) ? $urandom_range(Lines - 1) : -1;
      clear_on = ($urandom_range(99) < clear_percent) ? $urandom_range(Lines - 1) : -1;
      step(arrive_index, arrive_slot, release_lines, start_on, clear_on);
    end

    // Drain every chain and slot
    for (int round = 0; round < NUM_TRK + 2; round++) begin
      step(-1, -1, '1, -1, round % Lines);
    end
    quiet();
    for (int line = 0; line < Lines; line++) begin
      if (chain[line].size() != 0) begin
        $error("line slot %0d still has %0d trackers", line, chain[line].size());
        error_count++;
      end
    end

    $display("arrivals %0d, releases %0d, same-cycle head %0d, same-cycle join %0d", arrivals,
             wakes, same_cycle_head, same_cycle_join);
    $display("joins behind a slot %0d, in the start cycle %0d, slot wakes %0d, side slots %0d",
             slot_joins, start_joins, slot_wakes, side_slots);
    if (same_cycle_head == 0 || same_cycle_join == 0) begin
      $error("the same-cycle arrival and release cases were not both reached");
      error_count++;
    end
    if (slot_joins == 0 || start_joins == 0 || slot_wakes == 0 || side_slots == 0) begin
      $error("the slot cases were not all reached");
      error_count++;
    end
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
