// ============================================================================
// tb_mhn_rst_sync.sv : Assert and release timing of mhn_rst_sync
// ============================================================================

module tb_mhn_rst_sync;

  localparam int Configs = 2;
  localparam int Stages[Configs] = '{2, 3};
  localparam int Pulses = 40;
  localparam int TimeLimit = 100000;

  logic clk;
  logic rst_n;
  int error_count;
  int releases[Configs];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int StageCount = Stages[config_index];

    logic sync_rst_n;
    int   edges_since_release;

    mhn_rst_sync #(
        .STAGES(StageCount)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .sync_rst_n(sync_rst_n)
    );

    // Assert follows the input without a clock edge
    always @(negedge rst_n) begin
      #1;
      if (sync_rst_n !== 1'b0) begin
        $error("stages %0d: output still high 1 unit after reset asserted", StageCount);
        error_count++;
      end
    end

    // Release after exactly StageCount rising edges
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        edges_since_release = 0;
      end else begin
        edges_since_release++;
        #1;
        if (sync_rst_n !== (edges_since_release >= StageCount)) begin
          $error("stages %0d: output %b after %0d edges", StageCount, sync_rst_n,
                 edges_since_release);
          error_count++;
        end
        if (edges_since_release == StageCount) releases[config_index]++;
      end
    end
  end

  initial begin
    error_count = 0;
    rst_n       = 1'b0;
    fork
      begin
        // Pulses of random length, changed 2 or 3 units away from a rising
        // edge so that no change meets an edge
        #2;
        for (int pulse = 0; pulse < Pulses; pulse++) begin
          #($urandom_range(1, 6) * 5);
          rst_n = 1'b1;
          #($urandom_range(1, 16) * 5);
          rst_n = 1'b0;
        end
        #($urandom_range(1, 2) * 5);
        rst_n = 1'b1;
        #100;
      end
      begin
        #(TimeLimit);
        $fatal(1, "test did not finish in %0d time units", TimeLimit);
      end
    join_any
    disable fork;
    if (releases[0] == 0 || releases[1] == 0) begin
      $error("no release seen: %0d and %0d", releases[0], releases[1]);
      error_count++;
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
