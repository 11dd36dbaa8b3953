// ============================================================================
// mhn_fifo.sv : Synchronous valid/ready FIFO
// ============================================================================

module mhn_fifo #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FullCount = COUNT_WIDTH'(DEPTH);

  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic [ COUNT_WIDTH-1:0] entry_count;
  logic [ COUNT_WIDTH-1:0] next_count;
  logic                    not_full;
  logic                    push_fire;
  logic                    pop_fire;
  logic [       WIDTH-1:0] storage       [DEPTH];

  if (DEPTH < 1) begin : gen_bad_depth
    $error("mhn_fifo: DEPTH %0d is below 1", DEPTH);
  end

  // Handshakes, ready from a flop so that it is low in reset
  assign push_ready = not_full;
  assign pop_valid  = (entry_count != '0);
  assign push_fire  = push_valid & push_ready;
  assign pop_fire   = pop_valid & pop_ready;
  assign pop_data   = storage[read_pointer];
  assign count      = entry_count;

  always_comb begin
    next_count = entry_count;
    if (push_fire && !pop_fire) begin
      next_count = entry_count + 1'b1;
    end else if (pop_fire && !push_fire) begin
      next_count = entry_count - 1'b1;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      entry_count   <= '0;
      not_full      <= 1'b0;
    end else begin
      if (push_fire) begin
        write_pointer <= (write_pointer == LastEntry) ? '0 : write_pointer + 1'b1;
      end
      if (pop_fire) begin
        read_pointer <= (read_pointer == LastEntry) ? '0 : read_pointer + 1'b1;
      end
      entry_count <= next_count;
      not_full    <= (next_count != FullCount);
    end
  end

  // Storage, one enable per entry
  for (genvar entry = 0; entry < DEPTH; entry++) begin : gen_entry
    logic entry_write;

    assign entry_write = push_fire && (write_pointer == PointerWidth'(entry));

    always_ff @(posedge clk) begin
      if (entry_write) begin
        storage[entry] <= push_data;
      end
    end
  end

endmodule
