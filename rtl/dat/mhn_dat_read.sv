// ============================================================================
// mhn_dat_read.sv : AXI R register and beat routing
// ============================================================================

module mhn_dat_read
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    // ARID bits above the tracker index are zero
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Header lookup in the trackers
    output trk_idx_t      dat_trk_rid,
    input  trk_dat_rhdr_t trk_dat_rhdr,
    output logic          dat_trk_rlast,
    input  dbid_t         trk_dat_rdbid,
    output logic          dat_trk_rbeat_valid,

    // Memory beats seen per line
    input logic [NUM_DATBUF-1:0][1:0] seen_memory,

    // Beat held in the register
    input  logic                           r_out_taken,
    output logic                           r_to_buffer,
    output logic                           r_to_out,
    output logic          [  DATBUF_W-1:0] r_line,
    output logic                           r_data_id,
    output logic                           r_complete,
    output dbid_t                          r_dbid,
    output trk_dat_rhdr_t                  r_hdr,
    output resp_err_e                      r_err,
    output logic          [AXI_DATA_W-1:0] r_data
);

  typedef struct packed {
    logic [1:0]            resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_beat_t;

  logic          run_q;
  logic          valid_q;
  r_beat_t       beat_q;
  trk_dat_rhdr_t hdr_q;
  dbid_t         dbid_q;
  logic          take;
  logic          pop;

  // ==========================================================================
  // Register
  // ==========================================================================

  // Ready looks at the pop of the held beat, so a beat every cycle passes with
  // one register. This makes DAT out ready a path to RREADY without a flop,
  // which the port budgets allow for. The trackers are asked for the header
  // of the beat at the port, and the answer is held with the beat, so that
  // neither RREADY nor DAT out waits on the lookup.
  assign pop          = valid_q && (r_to_buffer || r_out_taken);
  assign m_axi_rready = run_q && (!valid_q || pop);
  assign take         = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (m_axi_rready) begin
        valid_q <= m_axi_rvalid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hdr_q       <= trk_dat_rhdr;
      dbid_q      <= trk_dat_rdbid;
      beat_q.resp <= m_axi_rresp;
      beat_q.last <= m_axi_rlast;
      beat_q.data <= m_axi_rdata;
    end
  end

  // ==========================================================================
  // Routing
  // ==========================================================================

  // A line is one burst of two beats, so RLAST is the beat index
  assign dat_trk_rid         = trk_idx_t'(m_axi_rid);
  assign dat_trk_rlast       = m_axi_rlast;

  // The pulse marks a beat taken from R, not its departure on DAT out, so a
  // tracker can hand over while its last beat still waits in the register
  assign dat_trk_rbeat_valid = take && !trk_dat_rhdr.to_buffer;

  assign r_hdr               = hdr_q;
  assign r_data_id           = beat_q.last;
  assign r_line              = hdr_q.line;
  assign r_to_buffer         = valid_q && hdr_q.to_buffer;
  assign r_to_out            = valid_q && !hdr_q.to_buffer;
  assign r_complete          = r_to_buffer && seen_memory[r_line][!r_data_id];
  assign r_dbid              = dbid_q;
  assign r_data              = beat_q.data;

  always_comb begin
    r_err = ERR_OK;
    if (beat_q.resp == AXI_RESP_SLVERR) begin
      r_err = ERR_DERR;
    end else if (beat_q.resp == AXI_RESP_DECERR) begin
      r_err = ERR_NDERR;
    end
  end

endmodule
