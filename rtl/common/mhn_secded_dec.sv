// ============================================================================
// mhn_secded_dec.sv : SECDED syndrome, detection and correction
// ============================================================================

module mhn_secded_dec #(
    parameter int DATA_WIDTH  = 47,
    parameter int CHECK_WIDTH = mhn_secded_pkg::check_width(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic [CHECK_WIDTH-1:0] check,
    output logic [CHECK_WIDTH-1:0] syndrome,
    output logic                   single_error,
    output logic                   double_error,
    output logic [ DATA_WIDTH-1:0] corrected_data
);

  import mhn_secded_pkg::*;

  localparam int HammingBits = CHECK_WIDTH - 1;

  logic [CHECK_WIDTH-1:0] expected_check;
  logic [HammingBits-1:0] position;
  logic                   parity_error;
  logic [ DATA_WIDTH-1:0] data_flip;
  logic                   check_bit_position;
  logic                   known_position;

  mhn_secded_enc #(
      .DATA_WIDTH (DATA_WIDTH),
      .CHECK_WIDTH(CHECK_WIDTH)
  ) u_enc (
      .data (data),
      .check(expected_check)
  );

  // Syndrome
  assign position     = expected_check[HammingBits-1:0] ^ check[HammingBits-1:0];
  assign parity_error = expected_check[HammingBits] ^ check[HammingBits] ^ (^position);
  assign syndrome     = {parity_error, position};

  // Position decode
  for (genvar bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin : gen_flip
    assign data_flip[bit_index] = (position == DataColumn[bit_index][HammingBits-1:0]);
  end

  // A check-bit position has at most one bit set
  assign check_bit_position = ((position & (position - 1'b1)) == '0);
  assign known_position = check_bit_position || (|data_flip);

  // An odd error that names no codeword position has at least three bits
  assign single_error = parity_error && known_position;
  assign double_error = (!parity_error && (position != '0)) || (parity_error && !known_position);
  assign corrected_data = data ^ (data_flip & {DATA_WIDTH{parity_error}});

endmodule
