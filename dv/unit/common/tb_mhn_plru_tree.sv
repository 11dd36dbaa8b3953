// ============================================================================
// tb_mhn_plru_tree.sv : Reference comparison of mhn_plru_tree
// ============================================================================

module tb_mhn_plru_tree;

  localparam int Configs = 4;
  localparam int Sizes[Configs] = '{2, 4, 16, 64};
  localparam int MaxSize = 64;
  localparam int RandomTrials = 20000;
  localparam int ExhaustiveLimit = 4;

  // Every check takes one or two time units
  localparam int TimeLimit = 1000000;

  int error_count;
  int done_count;
  int checks_done [Configs];

  // Reference walk over a way range, node numbering as in the design
  function automatic int reference_victim(input logic [MaxSize-2:0] state,
                                          input logic [MaxSize-1:0] eligible, input int size);
    int low;
    int high;
    int node;
    int middle;
    bit lower_any;
    bit upper_any;
    low  = 0;
    high = size;
    node = 0;
    while (high - low > 1) begin
      middle    = (low + high) / 2;
      lower_any = 1'b0;
      upper_any = 1'b0;
      for (int way = low; way < middle; way++) lower_any |= eligible[way];
      for (int way = middle; way < high; way++) upper_any |= eligible[way];
      if ((state[node] && upper_any) || !lower_any) begin
        low  = middle;
        node = 2 * node + 2;
      end else begin
        high = middle;
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  // Reference touch: every node whose range holds the way points away from it
  function automatic logic [MaxSize-2:0] reference_touch(input logic [MaxSize-2:0] state,
                                                         input int way, input int size);
    int low;
    int high;
    int node;
    int middle;
    low  = 0;
    high = size;
    node = 0;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (way < middle) begin
        state[node] = 1'b1;
        high        = middle;
        node        = 2 * node + 1;
      end else begin
        state[node] = 1'b0;
        low         = middle;
        node        = 2 * node + 2;
      end
    end
    return state;
  endfunction

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int Size = Sizes[config_index];
    localparam int WayWidth = $clog2(Size);
    localparam int NodeCount = Size - 1;

    logic [NodeCount-1:0] plru_state;
    logic [     Size-1:0] eligible;
    logic                 victim_valid;
    logic [ WayWidth-1:0] victim_way;
    logic                 touch_enable;
    logic [ WayWidth-1:0] touch_way;
    logic [NodeCount-1:0] plru_next;

    mhn_plru_tree #(
        .N(Size)
    ) u_dut (
        .plru_state  (plru_state),
        .eligible    (eligible),
        .victim_valid(victim_valid),
        .victim_way  (victim_way),
        .touch_enable(touch_enable),
        .touch_way   (touch_way),
        .plru_next   (plru_next)
    );

    task automatic check_one();
      logic [MaxSize-2:0] expected_next;
      int                 expected_victim;
      #1;
      expected_victim = reference_victim(MaxSize'(plru_state), MaxSize'(eligible), Size);
      expected_next = touch_enable ?
          reference_touch(MaxSize'(plru_state), int'(touch_way), Size) : (MaxSize - 1)'(plru_state);
      if (victim_valid !== (|eligible)) begin
        $error("N=%0d: victim_valid %b for eligible %h", Size, victim_valid, eligible);
        error_count++;
      end
      if (|eligible) begin
        if (int'(victim_way) != expected_victim || !eligible[victim_way]) begin
          $error("N=%0d: state %h eligible %h victim %0d, expected %0d", Size, plru_state,
                 eligible, victim_way, expected_victim);
          error_count++;
        end
      end
      if (plru_next !== expected_next[NodeCount-1:0]) begin
        $error("N=%0d: touch %0d of %h gave %h, expected %h", Size, touch_way, plru_state,
               plru_next, expected_next[NodeCount-1:0]);
        error_count++;
      end
      checks_done[config_index]++;
    endtask

    initial begin
      // Every state, mask and touch for small trees
      if (Size <= ExhaustiveLimit) begin
        for (int state = 0; state < (1 << NodeCount); state++) begin
          for (int mask = 0; mask < (1 << Size); mask++) begin
            for (int way = 0; way < 2 * Size; way++) begin
              plru_state   = NodeCount'(state);
              eligible     = Size'(mask);
              touch_enable = (way >= Size);
              touch_way    = WayWidth'(way % Size);
              check_one();
            end
          end
        end
      end

      // Random states, sparse and dense masks
      for (int trial = 0; trial < RandomTrials; trial++) begin
        plru_state = NodeCount'({$urandom, $urandom});
        eligible   = '0;
        for (int way = 0; way < Size; way++) begin
          eligible[way] = ($urandom_range(99) < (trial % 4) * 30 + 5);
        end
        touch_enable = $urandom_range(1);
        touch_way    = WayWidth'($urandom_range(Size - 1));
        check_one();
      end

      // After a touch with every way eligible, the touched way is never the victim
      for (int trial = 0; trial < 2000; trial++) begin
        plru_state   = NodeCount'({$urandom, $urandom});
        eligible     = '1;
        touch_enable = 1'b1;
        touch_way    = WayWidth'($urandom_range(Size - 1));
        #1;
        plru_state   = plru_next;
        touch_enable = 1'b0;
        #1;
        if (victim_way == touch_way) begin
          $error("N=%0d: way %0d is the victim right after its touch", Size, touch_way);
          error_count++;
        end
        checks_done[config_index]++;
      end
      done_count++;
    end
  end

  initial begin
    error_count = 0;
    done_count  = 0;
    fork
      wait (done_count == Configs);
      begin
        #(TimeLimit);
        $fatal(1, "checks did not finish in %0d time units", TimeLimit);
      end
    join_any
    disable fork;
    for (int index = 0; index < Configs; index++) begin
      if (checks_done[index] < RandomTrials) begin
        $error("config %0d ran %0d checks", index, checks_done[index]);
        error_count++;
      end
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
