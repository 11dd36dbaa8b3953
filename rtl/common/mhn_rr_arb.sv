// ============================================================================
// mhn_rr_arb.sv : Round-robin arbiter
// ============================================================================

module mhn_rr_arb #(
    parameter int N           = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] request,
    input  logic                   advance,
    output logic                   grant_valid,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index
);

  // The pointer reaches N after a grant to the last index, and every request
  // then waits for the plain search
  localparam int PointerWidth = $clog2(N + 1);

  logic [PointerWidth-1:0] pointer;
  logic [           N-1:0] priority_mask;
  logic [           N-1:0] masked_request;
  logic [           N-1:0] masked_grant;
  logic [           N-1:0] plain_grant;
  logic [ INDEX_WIDTH-1:0] masked_index;
  logic [ INDEX_WIDTH-1:0] plain_index;

  // Requests at or above the pointer go first
  always_comb begin
    for (int position = 0; position < N; position++) begin
      priority_mask[position] = PointerWidth'(position) >= pointer;
    end
  end

  assign masked_request = request & priority_mask;

  always_comb begin
    masked_grant = '0;
    masked_index = '0;
    for (int position = N - 1; position >= 0; position--) begin
      if (masked_request[position]) begin
        masked_grant = N'(1) << position;
        masked_index = INDEX_WIDTH'(position);
      end
    end
  end

  always_comb begin
    plain_grant = '0;
    plain_index = '0;
    for (int position = N - 1; position >= 0; position--) begin
      if (request[position]) begin
        plain_grant = N'(1) << position;
        plain_index = INDEX_WIDTH'(position);
      end
    end
  end

  assign grant_valid = |request;
  assign grant       = (|masked_request) ? masked_grant : plain_grant;
  assign grant_index = (|masked_request) ? masked_index : plain_index;

  // Pointer moves past the granted requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= PointerWidth'(grant_index) + PointerWidth'(1);
    end
  end

endmodule
