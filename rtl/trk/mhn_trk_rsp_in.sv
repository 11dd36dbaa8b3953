// ============================================================================
// mhn_trk_rsp_in.sv : RSP in decode of CompAck flits
// ============================================================================

module mhn_trk_rsp_in
  import mhn_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RSP in
    input  logic      rsp_in_valid,
    output logic      rsp_in_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The target, state and error of a CompAck carry nothing the trackers use
    input  rsp_flit_t rsp_in_flit,
    // verilator lint_on UNUSEDSIGNAL

    // Trackers and CompAck table
    input  logic       [NUM_TRK-1:0] entry_expects_ack,
    output logic                     ack_in,
    output logic       [NUM_TRK-1:0] comp_ack_here,
    input  logic                     ack_unexp_valid,
    input  unexp_log_t               ack_unexp,

    // Registers
    output logic       trk_csr_unexp_valid,
    output unexp_log_t trk_csr_unexp
);

  logic       rsp_in_ready_q;
  logic       rsp_in_fire;
  logic       ack_in_range;
  trk_idx_t   ack_index;
  logic       ack_expected;
  logic       snoop_response;
  logic       unexp_now;
  logic       unexp_valid_q;
  unexp_log_t unexp_q;

  // CompAck finds its tracker by DBID. Snoop responses and stash answers
  // belong to mhn_snp.
  assign rsp_in_fire = rsp_in_valid && rsp_in_ready_q;
  assign ack_in = rsp_in_fire && (rsp_in_flit.opcode == RSP_COMP_ACK);
  assign ack_in_range = (rsp_in_flit.dbid >> TRK_W) == '0;
  assign ack_index = rsp_in_flit.dbid[TRK_W-1:0];
  assign ack_expected = ack_in_range && entry_expects_ack[ack_index];
  assign snoop_response = (rsp_in_flit.opcode == RSP_SNP_RESP) ||
      (rsp_in_flit.opcode == RSP_SNP_RESP_FWDED) || (rsp_in_flit.opcode == RSP_STASH_ACCEPT) ||
      (rsp_in_flit.opcode == RSP_STASH_DECLINE);
  assign unexp_now = (ack_in && !ack_expected && !dbid_is_ack(
      rsp_in_flit.dbid
  )) || (rsp_in_fire && (rsp_in_flit.opcode != RSP_COMP_ACK) && !snoop_response);

  always_comb begin
    comp_ack_here = '0;
    comp_ack_here[ack_index] = ack_in && ack_expected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_ready_q <= 1'b0;
      unexp_valid_q  <= 1'b0;
    end else begin
      rsp_in_ready_q <= 1'b1;
      unexp_valid_q  <= unexp_now;
    end
  end

  always_ff @(posedge clk) begin
    if (unexp_now) begin
      unexp_q.is_dat <= 1'b0;
      unexp_q.src_id <= rsp_in_flit.src_id;
      unexp_q.txn_id <= rsp_in_flit.txn_id;
      unexp_q.opcode <= rsp_in_flit.opcode;
    end
  end

  assign rsp_in_ready        = rsp_in_ready_q;
  // The table reports a CompAck of its range one cycle after it arrived, as
  // the trackers report every other flit, so the two never coincide
  assign trk_csr_unexp_valid = unexp_valid_q || ack_unexp_valid;
  assign trk_csr_unexp       = unexp_valid_q ? unexp_q : ack_unexp;

endmodule
