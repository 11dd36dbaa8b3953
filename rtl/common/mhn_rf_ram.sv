// ============================================================================
// mhn_rf_ram.sv : Masked one-read one-write RAM over ASAP7 register files
// ============================================================================

module mhn_rf_ram #(
    parameter int DEPTH         = 16,
    parameter int WIDTH         = 256,
    parameter int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------

  localparam int MacroDepth = 32;
  localparam int MacroWidth = 46;
  localparam int MacroAddressWidth = 5;
  localparam int Tiles = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int PaddedWidth = Tiles * MacroWidth;

  if (DEPTH < 2 || DEPTH > MacroDepth || ADDRESS_WIDTH > MacroAddressWidth || WIDTH < 1)
  begin : gen_unsupported
    $error("mhn_rf_ram: no register file tiling for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

  // Padding bits are never written, because their mask is zero
  logic [      PaddedWidth-1:0] padded_write_data;
  logic [      PaddedWidth-1:0] padded_write_mask;
  logic [      PaddedWidth-1:0] padded_read_data;
  logic [MacroAddressWidth-1:0] macro_write_address;
  logic [MacroAddressWidth-1:0] macro_read_address;

  assign padded_write_data   = PaddedWidth'(write_data);
  assign padded_write_mask   = PaddedWidth'(write_mask);
  assign read_data           = padded_read_data[WIDTH-1:0];
  assign macro_write_address = MacroAddressWidth'(write_address);
  assign macro_read_address  = MacroAddressWidth'(read_address);

  // --------------------------------------------------------------------------
  // Macros side by side
  // --------------------------------------------------------------------------

  for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
    localparam int Offset = tile * MacroWidth;

    fakeregfile_32x46 u_macro (
        .rdata_out(padded_read_data[Offset+:MacroWidth]),
        .raddr_in (macro_read_address),
        .ren_in   (read_enable),
        .wdata_in (padded_write_data[Offset+:MacroWidth]),
        .waddr_in (macro_write_address),
        .wen_in   (write_enable),
        .wmask_in (padded_write_mask[Offset+:MacroWidth]),
        .rclk     (clk),
        .wclk     (clk)
    );
  end

  if (PaddedWidth > WIDTH) begin : gen_padding
    logic unused_padding;
    assign unused_padding = ^padded_read_data[PaddedWidth-1:WIDTH];
  end

endmodule
