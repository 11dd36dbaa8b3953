// ============================================================================
// tb_mhn_sp_ram.sv : Random access and backdoor test of mhn_sp_ram
// ============================================================================

module tb_mhn_sp_ram;

  localparam int Configs = 4;
  localparam int Depths[Configs] = '{256, 128, 32, 16};
  localparam int Widths[Configs] = '{879, 879, 54, 63};
  localparam bit InputStages[Configs] = '{1'b1, 1'b0, 1'b0, 1'b1};
  localparam int MaxWidth = 879;
  localparam int RandomWords = (MaxWidth + 31) / 32;
  localparam int Cycles = 3000;
  localparam int QuietStart = 1500;
  localparam int BackdoorRows = 40;
  localparam int TimeLimit = 200000;

  logic clk;
  logic rst_n;
  int   error_count;
  int   done_count;
  int   cycle;
  bit   quiet;
  int   reads_checked[Configs];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [MaxWidth-1:0] random_row();
    logic [RandomWords*32-1:0] row;
    for (int part = 0; part < RandomWords; part++) begin
      row[part*32+:32] = $urandom;
    end
    return MaxWidth'(row);
  endfunction

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int Depth = Depths[config_index];
    localparam int Width = Widths[config_index];
    localparam bit InputStage = InputStages[config_index];
    localparam int AddressWidth = $clog2(Depth);
    localparam int Latency = InputStage ? 2 : 1;

    logic                    access_enable;
    logic                    access_write;
    logic [AddressWidth-1:0] access_address;
    logic [       Width-1:0] access_data;
    logic [       Width-1:0] read_data;
    logic [       Width-1:0] model           [int];
    logic [       Width-1:0] expected        [Latency+1];
    bit                      expect_valid    [Latency+1];
    logic [       Width-1:0] last_read;
    bit                      last_read_known;

    mhn_sp_ram #(
        .DEPTH          (Depth),
        .WIDTH          (Width),
        .REGISTER_INPUTS(InputStage)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .access_enable (access_enable),
        .access_write  (access_write),
        .access_address(access_address),
        .access_data   (access_data),
        .read_data     (read_data)
    );

    // Addresses from a small pool so that reads meet earlier writes
    function automatic logic [AddressWidth-1:0] pick_address();
      if ($urandom_range(3) == 0) return AddressWidth'($urandom_range(Depth - 1));
      return AddressWidth'(($urandom_range(7) * 37 + Depth - 8) % Depth);
    endfunction

    initial begin
      logic [Width-1:0] row_data;
      logic [AddressWidth-1:0] row;

      access_enable   = 1'b0;
      access_write    = 1'b0;
      access_address  = '0;
      access_data     = '0;
      last_read_known = 1'b0;
      for (int stage = 0; stage <= Latency; stage++) expect_valid[stage] = 1'b0;
      wait (rst_n);

      // Rows written through the backdoor must read back through the port
      for (int index = 0; index < BackdoorRows; index++) begin
        row      = pick_address();
        row_data = Width'(random_row());
        u_dut.u_backdoor.write_row(int'(row), row_data);
        model[int'(row)] = row_data;
      end

      while (cycle < Cycles) begin
        @(negedge clk);

        // Check the read issued Latency cycles ago, and that data holds otherwise
        for (int stage = Latency; stage > 0; stage--) begin
          expected[stage]     = expected[stage-1];
          expect_valid[stage] = expect_valid[stage-1];
        end
        if (expect_valid[Latency]) begin
          reads_checked[config_index]++;
          if (read_data !== expected[Latency]) begin
            $error("%0dx%0d: read data mismatch at cycle %0d", Depth, Width, cycle);
            error_count++;
          end
          last_read       = expected[Latency];
          last_read_known = 1'b1;
        end else if (last_read_known && !quiet && read_data !== last_read) begin
          $error("%0dx%0d: read data changed without a read at cycle %0d", Depth, Width, cycle);
          error_count++;
        end

        // Next access
        access_enable  = !quiet && ($urandom_range(99) < 80);
        access_write   = ($urandom_range(99) < 40);
        access_address = pick_address();
        access_data    = Width'(random_row());
        expect_valid[0] = 1'b0;
        if (access_enable && access_write) begin
          model[int'(access_address)] = access_data;
        end else if (access_enable && model.exists(int'(access_address))) begin
          expected[0]     = model[int'(access_address)];
          expect_valid[0] = 1'b1;
        end else if (access_enable) begin
          // A read of a row never written makes the held data unknown
          last_read_known = 1'b0;
          access_enable   = 1'b0;
        end
        if (quiet) begin
          last_read_known = 1'b0;
        end
      end

      // Rows written through the port must read back through the backdoor
      @(negedge clk);
      access_enable = 1'b0;
      repeat (3) @(negedge clk);
      foreach (model[address]) begin
        u_dut.u_backdoor.read_row(address, row_data);
        if (row_data !== model[address]) begin
          $error("%0dx%0d: backdoor row %0d mismatch", Depth, Width, address);
          error_count++;
        end
      end
      done_count++;
    end
  end

  // Reset in the middle of the run, with the ports idle around it
  initial begin
    error_count = 0;
    done_count  = 0;
    cycle       = 0;
    quiet       = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    fork
      begin
        while (cycle < Cycles) begin
          @(posedge clk);
          cycle++;
          if (cycle == QuietStart) begin
            quiet = 1'b1;
            repeat (3) @(posedge clk);
            #3 rst_n = 1'b0;
            repeat (2) @(posedge clk);
            #3 rst_n = 1'b1;
            quiet = 1'b0;
          end
        end
        wait (done_count == Configs);
      end
      begin
        #(TimeLimit);
        $fatal(1, "test did not finish in %0d time units", TimeLimit);
      end
    join_any
    disable fork;
    for (int index = 0; index < Configs; index++) begin
      if (reads_checked[index] < Cycles / 10) begin
        $error("config %0d checked only %0d reads", index, reads_checked[index]);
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
