// ============================================================================
// tb_mhn_secded.sv : Exhaustive single and double error test of SECDED
// ============================================================================

module tb_mhn_secded;

  localparam int Configs = 4;
  localparam int DataWidths[Configs] = '{47, 57, 26, 4};
  localparam int MaxCodeWidth = 64;
  localparam int WordsPerConfig = 6;
  localparam int TripleTrials = 3000;
  localparam int TimeLimit = 2000000;

  int error_count;
  int done_count;
  int decodes[Configs];

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int DataWidth = DataWidths[config_index];
    localparam int CheckWidth = mhn_secded_pkg::check_width(DataWidth);
    localparam int CodeWidth = DataWidth + CheckWidth;

    logic [ DataWidth-1:0] data;
    logic [CheckWidth-1:0] check;
    logic [ DataWidth-1:0] received_data;
    logic [CheckWidth-1:0] received_check;
    logic [CheckWidth-1:0] syndrome;
    logic                  single_error;
    logic                  double_error;
    logic [ DataWidth-1:0] corrected_data;

    mhn_secded_enc #(
        .DATA_WIDTH(DataWidth)
    ) u_enc (
        .data (data),
        .check(check)
    );

    mhn_secded_dec #(
        .DATA_WIDTH(DataWidth)
    ) u_dec (
        .data          (received_data),
        .check         (received_check),
        .syndrome      (syndrome),
        .single_error  (single_error),
        .double_error  (double_error),
        .corrected_data(corrected_data)
    );

    // Reference encoder from codeword positions, independent of the table
    function automatic logic [CheckWidth-1:0] reference_check(input logic [DataWidth-1:0] word);
      logic [CheckWidth-1:0] result;
      int                    position;
      int                    bit_index;
      result    = '0;
      position  = 1;
      bit_index = 0;
      while (bit_index < DataWidth) begin
        if ((position & (position - 1)) != 0) begin
          for (int row = 0; row < CheckWidth - 1; row++) begin
            if ((position >> row) & 1) result[row] ^= word[bit_index];
          end
          bit_index++;
        end
        position++;
      end
      result[CheckWidth-1] = (^word) ^ (^result[CheckWidth-2:0]);
      return result;
    endfunction

    task automatic decode_and_check(input logic [CodeWidth-1:0] flips, input int flip_count);
      {received_check, received_data} = {check, data} ^ flips;
      #1;
      decodes[config_index]++;
      if (int'(single_error) + int'(double_error) != int'(syndrome != '0)) begin
        $error("W=%0d: flips %h: single %b double %b syndrome %h", DataWidth, flips, single_error,
               double_error, syndrome);
        error_count++;
      end
      if (flip_count == 0 && (single_error || double_error || syndrome != '0
                              || corrected_data !== data)) begin
        $error("W=%0d: clean word %h flagged, syndrome %h", DataWidth, data, syndrome);
        error_count++;
      end
      if (flip_count == 1 && (!single_error || double_error || corrected_data !== data)) begin
        $error("W=%0d: single flip %h: single %b double %b data %h", DataWidth, flips,
               single_error, double_error, corrected_data);
        error_count++;
      end
      if (flip_count == 2 && (single_error || !double_error)) begin
        $error("W=%0d: double flip %h: single %b double %b", DataWidth, flips, single_error,
               double_error);
        error_count++;
      end
    endtask

    initial begin
      for (int word = 0; word < WordsPerConfig; word++) begin
        case (word)
          0: data = '0;
          1: data = '1;
          default: begin
            data = DataWidth'({$urandom, $urandom});
          end
        endcase
        #1;
        if (check !== reference_check(data)) begin
          $error("W=%0d: check %h for %h, expected %h", DataWidth, check, data, reference_check(
                 data));
          error_count++;
        end

        decode_and_check('0, 0);
        for (int first = 0; first < CodeWidth; first++) begin
          decode_and_check(CodeWidth'(1) << first, 1);
          for (int second = first + 1; second < CodeWidth; second++) begin
            decode_and_check((CodeWidth'(1) << first) | (CodeWidth'(1) << second), 2);
          end
        end
      end
      // Triple errors: some name no position in a shortened code and must
      // then be reported as uncorrectable
      for (int trial = 0; trial < TripleTrials; trial++) begin
        logic [CodeWidth-1:0] flips;
        flips = '0;
        while ($countones(flips) < 3) flips[$urandom_range(CodeWidth-1)] = 1'b1;
        decode_and_check(flips, 3);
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
        $fatal(1, "decodes did not finish in %0d time units", TimeLimit);
      end
    join_any
    disable fork;
    for (int index = 0; index < Configs; index++) begin
      $display("data width %0d: %0d decodes", DataWidths[index], decodes[index]);
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
