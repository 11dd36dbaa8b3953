// ============================================================================
// mhn_secded_enc_cut.sv : Constant check bits for the cut directory proof
// ============================================================================

// Stands in for mhn_secded_enc in the cut directory proof only. The proof
// injects no row error, so the check bits are never read for a decision.
module mhn_secded_enc #(
    parameter int DATA_WIDTH  = 47,
    parameter int CHECK_WIDTH = mhn_secded_pkg::check_width(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] data,
    output logic [CHECK_WIDTH-1:0] check
);

  logic unused_data;

  assign unused_data = ^data;
  assign check       = '0;

endmodule
