// ============================================================================
// mhn_sp_ram_backdoor.sv : Testbench row access to every mhn_sp_ram
// ============================================================================

// Rows are read and written through events, so that a process of every tile
// takes part. One process at a time may call the tasks, and not at time 0,
// when the tile processes may not yet wait on the events. The tiling comes
// from the wrapper's own parameters, given by the bind.
module mhn_sp_ram_backdoor #(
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

  int                      backdoor_row;
  logic [PADDED_WIDTH-1:0] backdoor_data;
  int                      backdoor_done;
  event                    backdoor_write_event;
  event                    backdoor_read_event;

  // ==========================================================================
  // Tile processes
  // ==========================================================================

  // Tiles are placed from bit 0 up, the wide ones first. The block names
  // differ from the wrapper's, which the paths below name.
  for (genvar tile = 0; tile < TILES; tile++) begin : gen_port
    localparam int Width = (tile < WIDE_TILES) ? WIDE_WIDTH : TILE_WIDTH;
    localparam int Offset = (tile < WIDE_TILES) ? tile * WIDE_WIDTH :
        WIDE_TILES * WIDE_WIDTH + (tile - WIDE_TILES) * TILE_WIDTH;

    if (USE_FLOPS) begin : gen_f
      always @(backdoor_write_event) begin
        gen_flops.storage[backdoor_row] = backdoor_data[WIDTH-1:0];
        backdoor_done++;
      end

      always @(backdoor_read_event) begin
        backdoor_data[WIDTH-1:0] = gen_flops.storage[backdoor_row];
        backdoor_done++;
      end
    end else if (tile < WIDE_TILES) begin : gen_w
      always @(backdoor_write_event) begin
        gen_macros.gen_tile[tile].gen_wide.u_macro.mem[backdoor_row] = backdoor_data[Offset+:Width];
        backdoor_done++;
      end

      always @(backdoor_read_event) begin
        backdoor_data[Offset+:Width] = gen_macros.gen_tile[tile].gen_wide.u_macro.mem[backdoor_row];
        backdoor_done++;
      end
    end else if (USE_WIDE) begin : gen_n
      always @(backdoor_write_event) begin
        gen_macros.gen_tile[tile].gen_narrow.u_macro.mem[backdoor_row] =
            backdoor_data[Offset+:Width];
        backdoor_done++;
      end

      always @(backdoor_read_event) begin
        backdoor_data[Offset+:Width] =
            gen_macros.gen_tile[tile].gen_narrow.u_macro.mem[backdoor_row];
        backdoor_done++;
      end
    end else begin : gen_s
      always @(backdoor_write_event) begin
        gen_macros.gen_tile[tile].gen_short.u_macro.mem[backdoor_row] =
            backdoor_data[Offset+:Width];
        backdoor_done++;
      end

      always @(backdoor_read_event) begin
        backdoor_data[Offset+:Width] =
            gen_macros.gen_tile[tile].gen_short.u_macro.mem[backdoor_row];
        backdoor_done++;
      end
    end
  end

  // ==========================================================================
  // Row access
  // ==========================================================================

  function automatic void check_row(int row);
    if (row < 0 || row >= DEPTH) $fatal(1, "%m: row %0d outside %0d rows", row, DEPTH);
  endfunction

  task automatic write_row(input int row, input logic [WIDTH-1:0] row_data);
    check_row(row);
    backdoor_row  = row;
    backdoor_data = PADDED_WIDTH'(row_data);
    backdoor_done = 0;
    ->backdoor_write_event;
    wait (backdoor_done == TILES);
  endtask

  task automatic read_row(input int row, output logic [WIDTH-1:0] row_data);
    check_row(row);
    backdoor_row  = row;
    backdoor_data = '0;
    backdoor_done = 0;
    ->backdoor_read_event;
    wait (backdoor_done == TILES);
    row_data = backdoor_data[WIDTH-1:0];
  endtask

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
