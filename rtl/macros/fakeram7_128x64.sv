// ============================================================================
// fakeram7_128x64.sv : Simulation model of the 128x64 RAM macro
// ============================================================================

// Synthesis reads only the ports, so the library cell of this name is used.
module fakeram7_128x64 (
    input  logic        clk,
    output logic [63:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in
);

`ifndef SYNTHESIS
  logic [63:0] mem[128];

  // The testbench writes mem by hierarchical name too, so no always_ff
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
