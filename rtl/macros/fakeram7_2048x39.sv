// ============================================================================
// fakeram7_2048x39.sv : Simulation model of the 2048x39 RAM macro
// ============================================================================

// Synthesis reads only the ports, so the library cell of this name is used.
module fakeram7_2048x39 (
    input  logic        clk,
    output logic [38:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in
);

`ifndef SYNTHESIS
  logic [38:0] mem[2048];

  // The testbench access in the wrapper writes mem too, so no always_ff
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end
`endif

endmodule
