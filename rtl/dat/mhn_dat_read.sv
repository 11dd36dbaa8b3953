// ============================================================================
// mhn_dat_read.sv : AXI R skid buffer and beat routing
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

    // Beat at the head of the skid buffer
    input  logic                           r_out_taken,
    input  logic                           r_write_ready,
    output logic                           r_head_buffer,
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

  typedef struct packed {
    trk_dat_rhdr_t hdr;
    dbid_t         dbid;
    r_beat_t       beat;
  } r_entry_t;

  r_entry_t port_entry;
  r_entry_t head;
  logic     head_valid;
  logic     take;
  logic     pop;

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  // RREADY leaves a flop of the skid buffer, so DAT out ready reaches no
  // output port, and a beat still passes every cycle. The trackers are asked
  // for the header of the beat at the port, and the answer is held with the
  // beat, so that neither RREADY nor DAT out waits on the lookup.
  assign port_entry.hdr       = trk_dat_rhdr;
  assign port_entry.dbid      = trk_dat_rdbid;
  assign port_entry.beat.resp = m_axi_rresp;
  assign port_entry.beat.last = m_axi_rlast;
  assign port_entry.beat.data = m_axi_rdata;

  mhn_skid #(
      .WIDTH($bits(r_entry_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (port_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head)
  );

  assign pop                 = r_to_buffer || r_out_taken;
  assign take                = m_axi_rvalid && m_axi_rready;

  // ==========================================================================
  // Routing
  // ==========================================================================

  // A line is one burst of two beats, so RLAST is the beat index
  assign dat_trk_rid         = trk_idx_t'(m_axi_rid);
  assign dat_trk_rlast       = m_axi_rlast;

  // The pulse marks a beat taken from R, not its departure on DAT out, so a
  // tracker can hand over while its last beat still waits in the skid buffer
  assign dat_trk_rbeat_valid = take && !trk_dat_rhdr.to_buffer;

  assign r_hdr               = head.hdr;
  assign r_data_id           = head.beat.last;
  assign r_line              = head.hdr.line;

  // A beat for a buffer line waits at the head while DAT in takes the write port
  assign r_head_buffer       = head_valid && head.hdr.to_buffer;
  assign r_to_buffer         = r_head_buffer && r_write_ready;
  assign r_to_out            = head_valid && !head.hdr.to_buffer;
  assign r_complete          = r_to_buffer && seen_memory[r_line][!r_data_id];
  assign r_dbid              = head.dbid;
  assign r_data              = head.beat.data;

  always_comb begin
    r_err = ERR_OK;
    if (head.beat.resp == AXI_RESP_SLVERR) begin
      r_err = ERR_DERR;
    end else if (head.beat.resp == AXI_RESP_DECERR) begin
      r_err = ERR_NDERR;
    end
  end

endmodule
