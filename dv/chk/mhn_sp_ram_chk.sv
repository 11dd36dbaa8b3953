// ============================================================================
// mhn_sp_ram_chk.sv : Assertions bound to every mhn_sp_ram
// ============================================================================

module mhn_sp_ram_chk #(
    parameter int ADDRESS_WIDTH = 11,
    parameter int DEPTH         = 2048
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     access_enable,
    input logic                     access_write,
    input logic [ADDRESS_WIDTH-1:0] access_address
);

  a_enable_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(access_enable));
  a_access_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) access_enable |-> !$isunknown(
      {access_write, access_address}
  ));
  a_address_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      access_enable |-> (32'(access_address) < DEPTH));

endmodule

bind mhn_sp_ram mhn_sp_ram_chk #(
    .ADDRESS_WIDTH(ADDRESS_WIDTH),
    .DEPTH        (DEPTH)
) u_mhn_sp_ram_chk (.*);
