// ============================================================================
// mhn_trk_rsp.sv : RSP out arbiter and output register
// ============================================================================

module mhn_trk_rsp
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // Tracker messages
    input  logic      [NUM_TRK-1:0] entry_rsp_want,
    input  rsp_flit_t               entry_rsp_flit[NUM_TRK],
    output logic      [NUM_TRK-1:0] entry_rsp_sent,

    // Intake messages
    input  logic     req_trk_rsp_valid,
    input  req_rsp_t req_trk_rsp,
    output logic     trk_req_rsp_ready,

    // RSP out
    output logic      rsp_out_valid,
    input  logic      rsp_out_ready,
    output rsp_flit_t rsp_out_flit
);

  localparam int Sources = NUM_TRK + 1;
  localparam int IntakeSlot = NUM_TRK;

  logic      [        Sources-1:0] request;
  logic                            grant_valid;
  logic      [        Sources-1:0] grant;
  // verilator lint_off UNUSEDSIGNAL
  // The top bit only names the intake, which the grant vector already tells
  logic      [$clog2(Sources)-1:0] grant_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                            load;
  logic                            out_valid_q;
  rsp_flit_t                       out_flit_q;
  rsp_flit_t                       intake_flit;
  rsp_flit_t                       chosen_flit;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  assign request = {req_trk_rsp_valid, entry_rsp_want};

  mhn_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (load),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign load              = !out_valid_q || rsp_out_ready;
  assign entry_rsp_sent    = load ? grant[NUM_TRK-1:0] : '0;
  assign trk_req_rsp_ready = load && grant[IntakeSlot];

  // ==========================================================================
  // Flit
  // ==========================================================================

  always_comb begin
    intake_flit        = '0;
    intake_flit.tgt_id = req_trk_rsp.tgt_id;
    intake_flit.src_id = strap_node_id;
    intake_flit.txn_id = req_trk_rsp.txn_id;
    intake_flit.opcode = req_trk_rsp.opcode;
    intake_flit.resp   = ST_I;
    intake_flit.err    = req_trk_rsp.err;
  end

  always_comb begin
    if (grant[IntakeSlot]) begin
      chosen_flit = intake_flit;
    end else begin
      chosen_flit = entry_rsp_flit[grant_index[TRK_W-1:0]];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && grant_valid) begin
      out_flit_q <= chosen_flit;
    end
  end

  assign rsp_out_valid = out_valid_q;
  assign rsp_out_flit  = out_flit_q;

endmodule
