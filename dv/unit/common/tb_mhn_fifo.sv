// ============================================================================
// tb_mhn_fifo.sv : Random traffic test of mhn_fifo
// ============================================================================

module tb_mhn_fifo;

  localparam int Width = 16;
  localparam int Configs = 4;
  localparam int Depths[Configs] = '{1, 2, 3, 8};
  localparam int Cycles = 6000;
  localparam int ResetCycle = 2500;
  localparam int WatchdogLimit = 500;

  logic clk;
  logic rst_n;
  int error_count;
  int cycle;
  bit traffic_on;
  int pop_totals[Configs];
  int leftovers[Configs];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // One FIFO per depth, each with its own queue model
  // --------------------------------------------------------------------------

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int Depth = Depths[config_index];
    localparam int CountWidth = $clog2(Depth + 1);

    logic                  push_valid;
    logic                  push_ready;
    logic [     Width-1:0] push_data;
    logic                  pop_valid;
    logic                  pop_ready;
    logic [     Width-1:0] pop_data;
    logic [CountWidth-1:0] count;
    logic [     Width-1:0] model        [$];
    int                    idle_cycles;
    bit                    first_cycle;
    int                    push_percent;
    int                    pop_percent;

    mhn_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );

    // Stimulus, with rates that change every 500 cycles
    always @(negedge clk) begin
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(10, 100);
        pop_percent  = $urandom_range(10, 100);
      end
      push_valid <= traffic_on && ($urandom_range(99) < push_percent);
      push_data  <= Width'($urandom);
      pop_ready  <= ($urandom_range(99) < pop_percent);
    end

    // Compare with the model before the edge takes effect
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
        idle_cycles = 0;
        first_cycle = 1'b1;
        if (pop_valid !== 1'b0 || push_ready !== 1'b0 || count !== '0) begin
          $error("depth %0d: outputs not cleared in reset", Depth);
          error_count++;
        end
      end else begin
        if (count !== CountWidth'(model.size())) begin
          $error("depth %0d: count %0d, model %0d", Depth, count, model.size());
          error_count++;
        end
        // Ready comes from a flop, so it rises one cycle after reset
        if (push_ready !== (model.size() < Depth && !first_cycle)) begin
          $error("depth %0d: push_ready %b with %0d entries", Depth, push_ready, model.size());
          error_count++;
        end
        if (pop_valid !== (model.size() != 0)) begin
          $error("depth %0d: pop_valid %b with %0d entries", Depth, pop_valid, model.size());
          error_count++;
        end
        if (pop_valid && model.size() != 0 && pop_data !== model[0]) begin
          $error("depth %0d: pop_data %h, expected %h", Depth, pop_data, model[0]);
          error_count++;
        end
        idle_cycles++;
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          pop_totals[config_index]++;
          idle_cycles = 0;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end
        leftovers[config_index] = model.size();
        first_cycle = 1'b0;
        if (!traffic_on || model.size() == 0) begin
          idle_cycles = 0;
        end
        if (idle_cycles > WatchdogLimit) begin
          $fatal(1, "depth %0d: no pop for %0d cycles", Depth, idle_cycles);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence: reset, traffic, reset in mid-traffic, traffic, drain
  // --------------------------------------------------------------------------

  initial begin
    error_count = 0;
    cycle       = 0;
    traffic_on  = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    traffic_on = 1'b1;

    while (cycle < Cycles) begin
      @(posedge clk);
      cycle++;
      if (cycle == ResetCycle) begin
        #3 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end

    traffic_on = 1'b0;
    repeat (50) @(posedge clk);

    for (int index = 0; index < Configs; index++) begin
      if (pop_totals[index] < Cycles / 10 || leftovers[index] != 0) begin
        $error("config %0d: %0d pops, %0d left", index, pop_totals[index], leftovers[index]);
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
