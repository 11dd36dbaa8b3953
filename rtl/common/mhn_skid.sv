// ============================================================================
// mhn_skid.sv : Skid buffer with registered ready
// ============================================================================

module mhn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid;
  logic [WIDTH-1:0] main_data;
  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             ready_q;
  logic             main_load;
  logic             main_data_enable;
  logic             skid_data_enable;
  logic             main_valid_next;
  logic             skid_valid_next;

  assign in_ready         = ready_q;
  assign out_valid        = main_valid;
  assign out_data         = main_data;

  // Main register takes data whenever it is empty or being drained
  assign main_load        = !main_valid || out_ready;
  assign main_data_enable = main_load && (skid_valid || in_valid);
  assign skid_data_enable = !main_load && ready_q && in_valid;

  always_comb begin
    main_valid_next = main_valid;
    skid_valid_next = skid_valid;
    if (main_load) begin
      main_valid_next = skid_valid || (ready_q && in_valid);
      skid_valid_next = 1'b0;
    end else if (skid_data_enable) begin
      skid_valid_next = 1'b1;
    end
  end

  // Valid flags, ready held low in reset and for one cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      main_valid <= main_valid_next;
      skid_valid <= skid_valid_next;
      ready_q    <= !skid_valid_next;
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    if (main_data_enable) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (skid_data_enable) begin
      skid_data <= in_data;
    end
  end

endmodule
