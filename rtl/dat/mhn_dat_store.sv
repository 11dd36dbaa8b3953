// ============================================================================
// mhn_dat_store.sv : Buffer line store with byte valids
// ============================================================================

module mhn_dat_store
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SLOT_W    = DATBUF_W + 1,
    parameter int NUM_SLOTS = NUM_DATBUF * 2
) (
    input logic clk,
    input logic rst_n,

    // Reservation empties the line
    input logic                alloc_fire,
    input logic [DATBUF_W-1:0] alloc_line,

    // DAT in beat, written in its cycle
    input logic                in_accept,
    input logic [DATBUF_W-1:0] in_line,
    input logic                in_data_id,
    input logic                in_write,
    input logic [    BE_W-1:0] in_be,
    input logic [  DATA_W-1:0] in_data,

    // Memory beat, written when DAT in leaves the port free
    output logic                  r_write_ready,
    input  logic                  r_to_buffer,
    input  logic [  DATBUF_W-1:0] r_line,
    input  logic                  r_data_id,
    input  logic [AXI_DATA_W-1:0] r_data,

    // Atomic results, written last
    input  logic              amo_write_valid,
    output logic              amo_write_ready,
    input  logic [SLOT_W-1:0] amo_write_slot,
    input  logic              amo_write_operand,
    input  logic [  BE_W-1:0] amo_write_be,
    input  logic [DATA_W-1:0] amo_write_data,

    // Read requests, one granted per cycle
    input  logic              w_read_valid,
    input  logic [SLOT_W-1:0] w_read_slot,
    output logic              w_read_grant,
    input  logic              send_read_valid,
    input  logic [SLOT_W-1:0] send_read_slot,
    output logic              send_read_grant,
    input  logic              amo_read_valid,
    input  logic [SLOT_W-1:0] amo_read_slot,
    output logic              amo_read_grant,

    // Byte valids of the beats asked for, and the data one cycle after the read
    output logic [  BE_W-1:0] w_read_be,
    output logic [  BE_W-1:0] send_read_be,
    output logic [DATA_W-1:0] read_data,

    // Operand byte enables for the ALU
    input  logic [SLOT_W-1:0] amo_operand_slot,
    output logic [  BE_W-1:0] amo_operand_be,

    // Array ports and byte valids for the bound checker
    output logic                           store_write_valid,
    output logic [   SLOT_W-1:0]           store_write_slot,
    output logic [     BE_W-1:0]           store_write_be,
    output logic [   DATA_W-1:0]           store_write_data,
    output logic                           store_read_valid,
    output logic [   SLOT_W-1:0]           store_read_slot,
    output logic [NUM_SLOTS-1:0]           slot_full,
    output logic [NUM_SLOTS-1:0][BE_W-1:0] slot_written
);

  localparam int NumBeats = 2;
  localparam int NumReaders = 3;
  localparam int ReaderW = $clog2(NumReaders);
  localparam int ReaderWrite = 0;
  localparam int ReaderSend = 1;
  localparam int ReaderAmo = 2;

  typedef logic [DATBUF_W-1:0] line_idx_t;

  logic [    SLOT_W-1:0] in_slot;
  logic [    SLOT_W-1:0] r_slot;
  logic                  amo_write_fire;
  logic [    DATA_W-1:0] write_mask;
  logic [NumReaders-1:0] read_request;
  logic [NumReaders-1:0] read_grant;
  logic [   ReaderW-1:0] read_index;

  assign in_slot = {in_line, in_data_id};
  assign r_slot = {r_line, r_data_id};

  // ==========================================================================
  // Write port
  // ==========================================================================

  // DAT in is never held, an R beat waits in the skid buffer behind it, and
  // the atomic waits for both. Every write carries the mask of the bytes it
  // may set, so none needs a read of the array first.
  assign r_write_ready = !in_accept;
  assign amo_write_ready = !in_accept && !r_to_buffer;
  assign amo_write_fire = amo_write_valid && amo_write_ready;

  always_comb begin
    store_write_valid = 1'b0;
    store_write_slot  = amo_write_slot;
    store_write_be    = amo_write_be;
    store_write_data  = amo_write_data;
    if (in_accept) begin
      store_write_valid = 1'b1;
      store_write_slot  = in_slot;
      store_write_be    = in_write ? in_be : ~slot_written[in_slot];
      store_write_data  = in_data;
    end else if (r_to_buffer) begin
      store_write_valid = 1'b1;
      store_write_slot  = r_slot;
      store_write_be    = ~slot_written[r_slot];
      store_write_data  = r_data;
    end else if (amo_write_valid) begin
      store_write_valid = 1'b1;
    end
  end

  always_comb begin
    for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
      write_mask[byte_index*8+:8] = {8{store_write_be[byte_index]}};
    end
  end

  // ==========================================================================
  // Byte valids
  // ==========================================================================

  // Write data lands on its byte enables. Snoop and memory data fill only the
  // bytes that write data has not written, so either may arrive first.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : gen_slot
    localparam line_idx_t SlotLine = line_idx_t'(slot / NumBeats);

    logic in_hit;
    logic r_hit;
    logic operand_line_hit;
    logic operand_slot_hit;

    assign in_hit = in_accept && in_slot == SLOT_W'(slot);
    assign r_hit = r_to_buffer && r_slot == SLOT_W'(slot);
    assign operand_line_hit = amo_write_fire && amo_write_operand &&
        amo_write_slot[SLOT_W-1:1] == SlotLine;
    assign operand_slot_hit = operand_line_hit && amo_write_slot == SLOT_W'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else if (alloc_fire && alloc_line == SlotLine) begin
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= '0;
      end else if (operand_line_hit) begin
        // The operand line now holds the old value for CompData, marked by its
        // byte valids alone, so its other beat is sent with be all zero.
        slot_full[slot]    <= 1'b0;
        slot_written[slot] <= operand_slot_hit ? amo_write_be : '0;
      end else begin
        if ((in_hit && !in_write) || r_hit) begin
          slot_full[slot] <= 1'b1;
        end
        if (in_hit && in_write) begin
          slot_written[slot] <= slot_written[slot] | in_be;
        end
      end
    end
  end

  assign amo_operand_be = slot_written[amo_operand_slot];

  // ==========================================================================
  // Read port
  // ==========================================================================

  always_comb begin
    read_request              = '0;
    read_request[ReaderWrite] = w_read_valid;
    read_request[ReaderSend]  = send_read_valid;
    read_request[ReaderAmo]   = amo_read_valid;
  end

  mhn_rr_arb #(
      .N(NumReaders)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request),
      .advance    (1'b1),
      .grant_valid(store_read_valid),
      .grant      (read_grant),
      .grant_index(read_index)
  );

  assign w_read_grant    = read_grant[ReaderWrite];
  assign send_read_grant = read_grant[ReaderSend];
  assign amo_read_grant  = read_grant[ReaderAmo];

  always_comb begin
    unique case (read_index)
      ReaderW'(ReaderWrite): store_read_slot = w_read_slot;
      ReaderW'(ReaderSend):  store_read_slot = send_read_slot;
      default:               store_read_slot = amo_read_slot;
    endcase
  end

  // A sent or written line is full, except the operand line of an atomic
  // after its run. The byte valids are looked up for each reader before the
  // grant, which keeps W and DAT out ready off the lookup.
  assign w_read_be    = slot_full[w_read_slot] ? '1 : slot_written[w_read_slot];
  assign send_read_be = slot_full[send_read_slot] ? '1 : slot_written[send_read_slot];

  // ==========================================================================
  // Array
  // ==========================================================================

  mhn_rf_ram #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(DATA_W)
  ) u_array (
      .clk          (clk),
      .write_enable (store_write_valid),
      .write_address(store_write_slot),
      .write_data   (store_write_data),
      .write_mask   (write_mask),
      .read_enable  (store_read_valid),
      .read_address (store_read_slot),
      .read_data    (read_data)
  );

endmodule
