// ============================================================================
// tb_mhn_rr_arb.sv : Random and fairness test of mhn_rr_arb
// ============================================================================

module tb_mhn_rr_arb;

  localparam int Configs = 4;
  localparam int Sizes[Configs] = '{1, 3, 8, 72};
  localparam int MaxSize = 72;
  localparam int Cycles = 4000;
  localparam int ResetCycle = 1700;
  localparam int FairStart = 3000;

  logic clk;
  logic rst_n;
  int   error_count;
  int   cycle;
  bit   fair_phase;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int Size = Sizes[config_index];
    localparam int IndexWidth = (Size > 1) ? $clog2(Size) : 1;

    logic [      Size-1:0] request;
    logic                  advance;
    logic                  grant_valid;
    logic [      Size-1:0] grant;
    logic [IndexWidth-1:0] grant_index;
    int                    pointer;
    int                    expected;
    int                    waiting         [Size];
    int                    request_percent;

    mhn_rr_arb #(
        .N(Size)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (advance),
        .grant_valid(grant_valid),
        .grant      (grant),
        .grant_index(grant_index)
    );

    always @(negedge clk) begin
      if (cycle % 200 == 0) request_percent = $urandom_range(3, 90);
      for (int position = 0; position < Size; position++) begin
        request[position] <= fair_phase || ($urandom_range(99) < request_percent);
      end
      advance <= fair_phase || ($urandom_range(3) != 0);
    end

    // Reference: first request at or after the pointer, cyclically
    always @(posedge clk) begin
      if (!rst_n) begin
        pointer = 0;
        for (int position = 0; position < Size; position++) waiting[position] = 0;
      end else begin
        expected = -1;
        for (int offset = 0; offset < Size; offset++) begin
          if (expected < 0 && request[(pointer+offset)%Size]) expected = (pointer + offset) % Size;
        end
        if (grant_valid !== (expected >= 0)) begin
          $error("N=%0d: grant_valid %b, expected %0d", Size, grant_valid, expected);
          error_count++;
        end
        if (expected >= 0 && (grant !== (Size'(1) << expected) || int'(grant_index) != expected)) begin
          $error("N=%0d: grant %h index %0d, expected %0d", Size, grant, grant_index, expected);
          error_count++;
        end
        if (expected < 0 && grant !== '0) begin
          $error("N=%0d: grant %h with no request", Size, grant);
          error_count++;
        end
        if (advance && expected >= 0) pointer = (expected + 1) % Size;

        // Under full load every requester waits fewer than Size grants
        for (int position = 0; position < Size; position++) begin
          if (fair_phase && request[position] && advance && !grant[position]) waiting[position]++;
          else waiting[position] = 0;
          if (waiting[position] >= Size) begin
            $fatal(1, "N=%0d: requester %0d starved for %0d grants", Size, position,
                   waiting[position]);
          end
        end
      end
    end
  end

  initial begin
    error_count = 0;
    cycle       = 0;
    fair_phase  = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    while (cycle < Cycles) begin
      @(posedge clk);
      cycle++;
      fair_phase = (cycle >= FairStart);
      if (cycle == ResetCycle) begin
        #3 rst_n = 1'b0;
        @(posedge clk);
        #3 rst_n = 1'b1;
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
