// ============================================================================
// mhn_secded_enc.sv : SECDED check bit encoder
// ============================================================================

module mhn_secded_enc #(
    parameter int DATA_WIDTH  = 47,
    parameter int CHECK_WIDTH = mhn_secded_pkg::check_width(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] data,
    output logic [CHECK_WIDTH-1:0] check
);

  import mhn_secded_pkg::*;

  localparam int HammingBits = CHECK_WIDTH - 1;

  if (DATA_WIDTH < 2 || DATA_WIDTH > MaxDataWidth || CHECK_WIDTH != check_width(
          DATA_WIDTH
      )) begin : gen_bad_width
    $error(
        "mhn_secded_enc: DATA_WIDTH %0d with CHECK_WIDTH %0d is not supported",
        DATA_WIDTH,
        CHECK_WIDTH
    );
  end

  logic [HammingBits-1:0] hamming;

  // Hamming bits from the check matrix
  always_comb begin
    hamming = '0;
    for (int bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
      for (int row = 0; row < HammingBits; row++) begin
        hamming[row] ^= data[bit_index] & DataColumn[bit_index][row];
      end
    end
  end

  // Overall parity over data and Hamming bits
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
