// ============================================================================
// mhn_sp_ram.sv : Single-port RAM wrapper over ASAP7 macros
// ============================================================================

module mhn_sp_ram #(
    parameter int DEPTH           = 256,
    parameter int WIDTH           = 879,
    parameter bit REGISTER_INPUTS = 1'b0,
    parameter int ADDRESS_WIDTH   = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     access_enable,
    input  logic                     access_write,
    input  logic [ADDRESS_WIDTH-1:0] access_address,
    input  logic [        WIDTH-1:0] access_data,
    output logic [        WIDTH-1:0] read_data
);

  // --------------------------------------------------------------------------
  // Array selection
  // --------------------------------------------------------------------------

  localparam int FlopLimitBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) < FlopLimitBits;
  localparam bit UseWideMacro = !UseFlops && (DEPTH == 256);
  localparam bit UseShortMacro = !UseFlops && (DEPTH == 128);

  // Tiles are placed from bit 0 up. A 256-row array takes 256-bit macros and
  // fills the rest of its width with 34-bit ones.
  localparam int WideWidth = 256;
  localparam int NarrowWidth = 34;
  localparam int WideTiles = UseWideMacro ? (WIDTH / WideWidth) : 0;
  localparam int RestWidth = WIDTH - WideTiles * WideWidth;
  localparam int TileWidth = UseWideMacro ? NarrowWidth : (UseShortMacro ? 64 : WIDTH);
  localparam int RestTiles = (RestWidth + TileWidth - 1) / TileWidth;
  localparam int Tiles = WideTiles + RestTiles;
  localparam int PaddedWidth = WideTiles * WideWidth + RestTiles * TileWidth;

  if (!UseFlops && !UseWideMacro && !UseShortMacro) begin : gen_unsupported
    $error("mhn_sp_ram: no macro tiling for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

  // --------------------------------------------------------------------------
  // Optional input stage
  // --------------------------------------------------------------------------

  logic                     array_enable;
  logic                     array_write;
  logic [ADDRESS_WIDTH-1:0] array_address;
  logic [        WIDTH-1:0] array_data;

  if (REGISTER_INPUTS) begin : gen_input_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        array_enable <= 1'b0;
        array_write  <= 1'b0;
      end else begin
        array_enable <= access_enable;
        array_write  <= access_write;
      end
    end

    always_ff @(posedge clk) begin
      if (access_enable) begin
        array_address <= access_address;
        array_data    <= access_data;
      end
    end
  end else begin : gen_direct
    assign array_enable  = access_enable;
    assign array_write   = access_write;
    assign array_address = access_address;
    assign array_data    = access_data;

    // Reset only feeds the input stage
    logic unused_rst_n;
    assign unused_rst_n = rst_n;
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic [PaddedWidth-1:0] padded_write_data;
  logic [PaddedWidth-1:0] padded_read_data;

  assign padded_write_data = PaddedWidth'(array_data);
  assign read_data         = padded_read_data[WIDTH-1:0];

  if (UseFlops) begin : gen_flops
    logic [WIDTH-1:0] storage[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // A plain always block, because the testbench writes the array by name too
    always @(posedge clk) begin
      if (array_enable && array_write) begin
        storage[array_address] <= array_data;
      end
    end

    always_ff @(posedge clk) begin
      if (array_enable && !array_write) begin
        read_data_q <= storage[array_address];
      end
    end

    assign padded_read_data = read_data_q;

  end else begin : gen_macros
    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
      localparam bit IsWide = (tile < WideTiles);
      localparam int Width = IsWide ? WideWidth : TileWidth;
      localparam int Offset = IsWide ? tile * WideWidth :
          (WideTiles * WideWidth + (tile - WideTiles) * TileWidth);

      logic [Width-1:0] tile_read_data;
      logic [Width-1:0] tile_write_data;

      assign tile_write_data                 = padded_write_data[Offset+:Width];
      assign padded_read_data[Offset+:Width] = tile_read_data;

      if (IsWide) begin : gen_wide
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .rd_out (tile_read_data),
            .we_in  (array_write),
            .ce_in  (array_enable),
            .addr_in(array_address),
            .wd_in  (tile_write_data)
        );

      end else if (UseWideMacro) begin : gen_narrow
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .rd_out (tile_read_data),
            .we_in  (array_write),
            .ce_in  (array_enable),
            .addr_in(array_address),
            .wd_in  (tile_write_data)
        );

      end else begin : gen_short
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .rd_out (tile_read_data),
            .we_in  (array_write),
            .ce_in  (array_enable),
            .addr_in(array_address),
            .wd_in  (tile_write_data)
        );

      end
    end
  end

  if (PaddedWidth > WIDTH) begin : gen_padding
    logic unused_padding;
    assign unused_padding = ^padded_read_data[PaddedWidth-1:WIDTH];
  end

endmodule
