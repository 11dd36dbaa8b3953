// ============================================================================
// mhn_cov_rf_ram.sv : Register file wrapper cover points
// ============================================================================

module mhn_cov_rf_ram #(
    parameter int WIDTH         = 256,
    parameter int ADDRESS_WIDTH = 4
) (
    input logic                     clk,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic [        WIDTH-1:0] write_mask,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address
);

  // The wrapper has no reset, so the points count from the first clock

  c_write_full_mask :
  cover property (@(posedge clk) write_enable && (write_mask == '1));

  c_write_part_mask :
  cover property (@(posedge clk) write_enable && (write_mask != '1) && (write_mask != '0));

  c_read_with_write :
  cover property (@(posedge clk) read_enable && write_enable && (read_address != write_address));

endmodule

bind mhn_rf_ram mhn_cov_rf_ram #(
    .WIDTH        (WIDTH),
    .ADDRESS_WIDTH(ADDRESS_WIDTH)
) u_mhn_cov_rf_ram (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_mask   (write_mask),
    .read_enable  (read_enable),
    .read_address (read_address)
);
