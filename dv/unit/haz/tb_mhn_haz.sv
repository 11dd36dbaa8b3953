// ============================================================================
// tb_mhn_haz.sv : Chain order and wake-up test of mhn_haz
// ============================================================================

module tb_mhn_haz;

  import mhn_pkg::*;

  localparam int Lines = 4;
  localparam int RandomCycles = 20000;
  localparam int ResetCycle = 9000;
  localparam int WatchdogLimit = 2000;

  logic                   clk;
  logic                   rst_n;
  logic                   arrive_valid;
  trk_idx_t               arrive_trk;
  line_t                  arrive_line;
  logic                   chained;
  logic     [NUM_TRK-1:0] release_vector;
  logic     [NUM_TRK-1:0] woken;
  line_t                  line_out        [NUM_TRK];

  int                     error_count;
  int                     cycle;
  int                     idle_cycles;
  int                     same_cycle_head;
  int                     same_cycle_join;
  int                     arrivals;
  int                     wakes;

  // Model: trackers of each line in arrival order, front is head
  int                     chain           [  Lines] [$];
  bit                     busy            [NUM_TRK];
  line_t                  line_value      [  Lines];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mhn_haz u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_haz_arrive_valid(arrive_valid),
      .trk_haz_arrive_trk  (arrive_trk),
      .trk_haz_arrive_line (arrive_line),
      .haz_trk_chained     (chained),
      .trk_haz_release     (release_vector),
      .haz_trk_woken       (woken),
      .haz_trk_line        (line_out)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  function automatic void model_clear();
    for (int line = 0; line < Lines; line++) chain[line].delete();
    for (int index = 0; index < NUM_TRK; index++) busy[index] = 1'b0;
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
  // (negative: none), and release of the heads of the lines in release_lines
  task automatic step(int arrive_index, int arrive_slot, bit [Lines-1:0] release_lines);
    logic [NUM_TRK-1:0] expected_woken;
    bit                 expected_chained;
    int                 head;
    @(negedge clk);
    arrive_valid   = (arrive_index >= 0);
    arrive_trk     = (arrive_index >= 0) ? trk_idx_t'(arrive_index) : '0;
    arrive_line    = (arrive_slot >= 0) ? line_value[arrive_slot] : '0;
    release_vector = '0;
    expected_woken = '0;
    for (int line = 0; line < Lines; line++) begin
      if (release_lines[line] && chain[line].size() > 0) begin
        head = chain[line][0];
        release_vector[head] = 1'b1;
        if (chain[line].size() > 1) expected_woken[chain[line][1]] = 1'b1;
      end
    end
    expected_chained = 1'b0;
    if (arrive_index >= 0) begin
      expected_chained = (chain[arrive_slot].size() > 1) ||
          ((chain[arrive_slot].size() == 1) && !release_lines[arrive_slot]);
      if (chain[arrive_slot].size() == 1 && release_lines[arrive_slot]) same_cycle_head++;
      if (chain[arrive_slot].size() > 1 && release_lines[arrive_slot]) same_cycle_join++;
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
      if (release_lines[line] && chain[line].size() > 0) begin
        busy[chain[line][0]] = 1'b0;
        void'(chain[line].pop_front());
        wakes++;
      end
    end
    if (arrive_index >= 0) begin
      chain[arrive_slot].push_back(arrive_index);
      busy[arrive_index] = 1'b1;
      arrivals++;
      if (line_out[arrive_index] !== line_value[arrive_slot]) begin
        $error("cycle %0d: line of tracker %0d is %h", cycle, arrive_index, line_out[arrive_index]);
        error_count++;
      end
    end
    if (arrive_index >= 0 || release_vector != '0) idle_cycles = 0;
  endtask

  task automatic quiet();
    @(negedge clk);
    arrive_valid   = 1'b0;
    release_vector = '0;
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

    error_count    = 0;
    arrive_valid   = 1'b0;
    arrive_trk     = '0;
    arrive_line    = '0;
    release_vector = '0;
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

    // Random arrivals and completions on a few lines
    arrive_percent  = 50;
    release_percent = 20;
    for (int iteration = 0; iteration < RandomCycles; iteration++) begin
      if (iteration % 1000 == 0) begin
        arrive_percent  = $urandom_range(10, 90);
        release_percent = $urandom_range(5, 60);
      end
      if (iteration == ResetCycle) begin
        @(negedge clk);
        rst_n = 1'b0;
        arrive_valid = 1'b0;
        release_vector = '0;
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
      step(arrive_index, arrive_slot, release_lines);
    end

    // Drain every chain
    for (int round = 0; round < NUM_TRK + 2; round++) step(-1, -1, '1);
    quiet();
    for (int line = 0; line < Lines; line++) begin
      if (chain[line].size() != 0) begin
        $error("line slot %0d still has %0d trackers", line, chain[line].size());
        error_count++;
      end
    end

    $display("arrivals %0d, releases %0d, same-cycle head %0d, same-cycle join %0d", arrivals,
             wakes, same_cycle_head, same_cycle_join);
    if (same_cycle_head == 0 || same_cycle_join == 0) begin
      $error("the same-cycle arrival and release cases were not both reached");
      error_count++;
    end
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", error_count);
    $finish;
  end

endmodule
