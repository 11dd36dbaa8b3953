// ============================================================================
// mhn_dat_intake.sv : DAT in decode and line match
// ============================================================================

module mhn_dat_intake
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DAT in
    input  logic      dat_in_valid,
    output logic      dat_in_ready,
    // The line store takes be and data, and the slice ignores tgt_id and err
    // verilator lint_off UNUSEDSIGNAL
    input  dat_flit_t dat_in_flit,
    // verilator lint_on UNUSEDSIGNAL

    // Line state
    input logic      [NUM_DATBUF-1:0]      line_owned,
    input agent_t                          line_owner[NUM_DATBUF],
    input buf_kind_t [NUM_DATBUF-1:0]      line_kind,
    input logic      [NUM_DATBUF-1:0]      line_still,
    input logic      [NUM_DATBUF-1:0][1:0] seen_write,
    input logic      [NUM_DATBUF-1:0][1:0] seen_snoop,

    // Accepted beat
    output logic                in_accept,
    output logic [DATBUF_W-1:0] in_line,
    output logic                in_snoop,
    output logic                in_fwded,
    output logic                in_complete,

    // Registers
    output logic       dat_csr_unexp_valid,
    output unexp_log_t dat_csr_unexp
);

  typedef logic [DATBUF_W-1:0] line_idx_t;

  logic                        ready_q;
  logic                        in_fire;
  logic                        in_known;
  agent_t                      write_agent;
  logic                        write_named;
  logic       [NUM_DATBUF-1:0] write_match;
  line_idx_t                   write_line;
  agent_t                      snoop_agent;
  logic                        snoop_named;
  logic       [NUM_DATBUF-1:0] snoop_match;
  line_idx_t                   snoop_line;
  logic                        in_any;
  logic       [           1:0] in_seen;
  logic                        in_dup;
  logic                        unexp_valid_q;
  unexp_log_t                  unexp_q;

  // Every flit is taken from the cycle after reset, because lines are reserved in advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign dat_in_ready = ready_q;
  assign in_fire      = dat_in_valid && ready_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  always_comb begin
    in_known = 1'b1;
    in_snoop = 1'b0;
    in_fwded = 1'b0;
    case (dat_in_flit.opcode)
      DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA: in_snoop = 1'b0;
      DAT_SNP_RESP_DATA: in_snoop = 1'b1;
      DAT_SNP_RESP_DATA_FWDED: begin
        in_snoop = 1'b1;
        in_fwded = 1'b1;
      end
      default: in_known = 1'b0;
    endcase
  end

  // ==========================================================================
  // Line match
  // ==========================================================================

  // Write data names its tracker by DBID and snoop data its agent by TxnID.
  // Both readings are matched at once and the opcode picks one at the end,
  // which keeps the opcode off the compare path. A line takes only the kinds
  // of data it was reserved for, so a flit of another kind is dropped here,
  // before the line store is written.
  assign write_agent = agent_of_trk(trk_idx_t'(dat_in_flit.dbid));
  assign write_named = (dat_in_flit.dbid < dbid_t'(NUM_TRK));
  assign snoop_agent = snp_txn_agent(dat_in_flit.txn_id);
  assign snoop_named = snp_txn_known(dat_in_flit.txn_id);

  always_comb begin
    for (int line = 0; line < NUM_DATBUF; line++) begin
      write_match[line] = line_owned[line] && line_still[line] && line_kind[line].write &&
          write_named && (write_agent == line_owner[line]);
      snoop_match[line] = line_owned[line] && line_still[line] && line_kind[line].snoop &&
          snoop_named && (snoop_agent == line_owner[line]);
    end
  end

  // An agent owns at most one line of each kind, and the lowest match is taken
  always_comb begin
    write_line = '0;
    snoop_line = '0;
    for (int line = NUM_DATBUF - 1; line >= 0; line--) begin
      if (write_match[line]) begin
        write_line = line_idx_t'(line);
      end
      if (snoop_match[line]) begin
        snoop_line = line_idx_t'(line);
      end
    end
  end

  assign in_any      = in_snoop ? (|snoop_match) : (|write_match);
  assign in_line     = in_snoop ? snoop_line : write_line;
  assign in_seen     = in_snoop ? seen_snoop[snoop_line] : seen_write[write_line];
  assign in_dup      = in_seen[dat_in_flit.data_id];
  assign in_accept   = in_fire && in_known && in_any && !in_dup;
  assign in_complete = in_accept && in_seen[!dat_in_flit.data_id];

  // ==========================================================================
  // Unexpected flits, logged and dropped
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexp_valid_q <= 1'b0;
      unexp_q       <= '0;
    end else begin
      unexp_valid_q <= in_fire && !in_accept;
      if (in_fire && !in_accept) begin
        unexp_q.is_dat <= 1'b1;
        unexp_q.src_id <= dat_in_flit.src_id;
        unexp_q.txn_id <= dat_in_flit.txn_id;
        unexp_q.opcode <= {1'b0, dat_in_flit.opcode};
      end
    end
  end

  assign dat_csr_unexp_valid = unexp_valid_q;
  assign dat_csr_unexp       = unexp_q;

endmodule
