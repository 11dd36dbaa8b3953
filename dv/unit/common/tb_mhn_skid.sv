// ============================================================================
// tb_mhn_skid.sv : Random traffic and throughput test of mhn_skid
// ============================================================================

module tb_mhn_skid;

  localparam int Width = 12;
  localparam int Cycles = 6000;
  localparam int ResetCycle = 3100;
  localparam int StreamStart = 5000;
  localparam int StreamLength = 400;
  localparam int WatchdogLimit = 200;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;
  logic [Width-1:0] model            [$];
  int               error_count;
  int               cycle;
  int               idle_cycles;
  int               stream_transfers;
  int               valid_percent;
  int               ready_percent;
  bit               in_stream;
  bit               first_cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mhn_skid #(
      .WIDTH(Width)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Stimulus, valid held until accepted
  always @(negedge clk) begin
    if (cycle % 300 == 0) begin
      valid_percent = $urandom_range(5, 100);
      ready_percent = $urandom_range(5, 100);
    end
    in_stream = (cycle >= StreamStart) && (cycle < StreamStart + StreamLength);
    if (in_stream) begin
      in_valid  <= 1'b1;
      in_data   <= Width'($urandom);
      out_ready <= 1'b1;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < valid_percent);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Model check before each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      idle_cycles = 0;
      first_cycle = 1'b1;
      if (in_ready !== 1'b0) begin
        $error("in_ready set in reset");
        error_count++;
      end
      if (out_valid !== 1'b0) begin
        $error("out_valid set in reset");
        error_count++;
      end
    end else begin
      if (in_ready !== (model.size() < 2 && !first_cycle)) begin
        $error("in_ready %b with %0d held", in_ready, model.size());
        error_count++;
      end
      if (out_valid !== (model.size() != 0)) begin
        $error("out_valid %b with %0d held", out_valid, model.size());
        error_count++;
      end
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        $error("out_data %h, expected %h", out_data, model[0]);
        error_count++;
      end
      idle_cycles++;
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        idle_cycles = 0;
        if (in_stream) stream_transfers++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (model.size() == 0) idle_cycles = 0;
      first_cycle = 1'b0;
      if (idle_cycles > WatchdogLimit) begin
        $fatal(1, "no transfer for %0d cycles", idle_cycles);
      end
    end
  end

  initial begin
    error_count      = 0;
    cycle            = 0;
    stream_transfers = 0;
    in_valid         = 1'b0;
    out_ready        = 1'b0;
    rst_n            = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    while (cycle < Cycles) begin
      @(posedge clk);
      cycle++;
      if (cycle == ResetCycle) begin
        #4 rst_n = 1'b0;
        @(posedge clk);
        #4 rst_n = 1'b1;
      end
    end

    // A stream with ready held high must move one word every cycle
    if (stream_transfers < StreamLength - 3) begin
      $error("stream moved %0d of %0d words", stream_transfers, StreamLength);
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
