// ============================================================================
// mhn_sp_ram_backdoor.sv : Testbench row access to every mhn_sp_ram
// ============================================================================

// Each tile gets a port object whose methods name its array by hierarchical
// name from the wrapper's scope, so that a row is read or written in zero time
// by a loop over the tiles. The tiling comes from the wrapper's own
// parameters, given by the bind.
module mhn_sp_ram_backdoor
  import mhn_backdoor_pkg::*;
#(
    parameter int DEPTH        = 256,
    parameter int WIDTH        = 879,
    parameter bit USE_FLOPS    = 1'b0,
    parameter bit USE_WIDE     = 1'b1,
    parameter int WIDE_WIDTH   = 256,
    parameter int WIDE_TILES   = 3,
    parameter int TILE_WIDTH   = 34,
    parameter int TILES        = 7,
    parameter int PADDED_WIDTH = 904
) ();

  mhn_backdoor_port tile_port[TILES];

  // ==========================================================================
  // Tile ports
  // ==========================================================================

  // The block names differ from the wrapper's, which the paths below name
  for (genvar tile = 0; tile < TILES; tile++) begin : gen_port
    localparam int Width = (tile < WIDE_TILES) ? WIDE_WIDTH : TILE_WIDTH;

    if (USE_FLOPS) begin : gen_f
      class port extends mhn_backdoor_port;
        virtual function backdoor_bits_t read(int row);
          return backdoor_bits_t'(gen_flops.storage[row]);
        endfunction
        virtual function void write(int row, backdoor_bits_t row_data);
          gen_flops.storage[row] = row_data[WIDTH-1:0];
        endfunction
      endclass

      initial begin
        port handle;
        handle          = new();
        tile_port[tile] = handle;
      end
    end else if (tile < WIDE_TILES) begin : gen_w
      class port extends mhn_backdoor_port;
        virtual function backdoor_bits_t read(int row);
          return backdoor_bits_t'(gen_macros.gen_tile[tile].gen_wide.u_macro.mem[row]);
        endfunction
        virtual function void write(int row, backdoor_bits_t row_data);
          gen_macros.gen_tile[tile].gen_wide.u_macro.mem[row] = row_data[Width-1:0];
        endfunction
      endclass

      initial begin
        port handle;
        handle          = new();
        tile_port[tile] = handle;
      end
    end else if (USE_WIDE) begin : gen_n
      class port extends mhn_backdoor_port;
        virtual function backdoor_bits_t read(int row);
          return backdoor_bits_t'(gen_macros.gen_tile[tile].gen_narrow.u_macro.mem[row]);
        endfunction
        virtual function void write(int row, backdoor_bits_t row_data);
          gen_macros.gen_tile[tile].gen_narrow.u_macro.mem[row] = row_data[Width-1:0];
        endfunction
      endclass

      initial begin
        port handle;
        handle          = new();
        tile_port[tile] = handle;
      end
    end else begin : gen_s
      class port extends mhn_backdoor_port;
        virtual function backdoor_bits_t read(int row);
          return backdoor_bits_t'(gen_macros.gen_tile[tile].gen_short.u_macro.mem[row]);
        endfunction
        virtual function void write(int row, backdoor_bits_t row_data);
          gen_macros.gen_tile[tile].gen_short.u_macro.mem[row] = row_data[Width-1:0];
        endfunction
      endclass

      initial begin
        port handle;
        handle          = new();
        tile_port[tile] = handle;
      end
    end
  end

  // ==========================================================================
  // Row access
  // ==========================================================================

  // Tiles are placed from bit 0 up, the wide ones first
  function automatic int tile_offset(int tile);
    if (tile < WIDE_TILES) return tile * WIDE_WIDTH;
    return WIDE_TILES * WIDE_WIDTH + (tile - WIDE_TILES) * TILE_WIDTH;
  endfunction

  function automatic void check_row(int row);
    if (row < 0 || row >= DEPTH) $fatal(1, "%m: row %0d outside %0d rows", row, DEPTH);
    foreach (tile_port[tile]) begin
      if (tile_port[tile] == null) $fatal(1, "%m: called before the tile ports were made");
    end
  endfunction

  function automatic logic [WIDTH-1:0] read_row(int row);
    logic [PADDED_WIDTH-1:0] padded;
    check_row(row);
    padded = '0;
    for (int tile = 0; tile < TILES; tile++) begin
      padded |= PADDED_WIDTH'(tile_port[tile].read(row)) << tile_offset(tile);
    end
    return padded[WIDTH-1:0];
  endfunction

  function automatic void write_row(int row, logic [WIDTH-1:0] row_data);
    logic [PADDED_WIDTH-1:0] padded;
    check_row(row);
    padded = PADDED_WIDTH'(row_data);
    for (int tile = 0; tile < TILES; tile++) begin
      tile_port[tile].write(row, BACKDOOR_W'(padded >> tile_offset(tile)));
    end
  endfunction

endmodule

bind mhn_sp_ram mhn_sp_ram_backdoor #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .USE_FLOPS   (UseFlops),
    .USE_WIDE    (UseWideMacro),
    .WIDE_WIDTH  (WideWidth),
    .WIDE_TILES  (WideTiles),
    .TILE_WIDTH  (TileWidth),
    .TILES       (Tiles),
    .PADDED_WIDTH(PaddedWidth)
) u_backdoor ();
