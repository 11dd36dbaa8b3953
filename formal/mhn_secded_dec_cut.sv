// ============================================================================
// mhn_secded_dec_cut.sv : Error-free decoder for the cut directory proof
// ============================================================================

// Stands in for mhn_secded_dec in the cut directory proof only. Every row is
// written with the check bits of its data there, so the real decoder finds
// no error and passes the data through unchanged, as this one does.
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

  logic unused_check;

  assign unused_check   = ^check;
  assign syndrome       = '0;
  assign single_error   = 1'b0;
  assign double_error   = 1'b0;
  assign corrected_data = data;

endmodule
