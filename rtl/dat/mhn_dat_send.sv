// ============================================================================
// mhn_dat_send.sv : Buffer sends and read streams to DAT out
// ============================================================================

module mhn_dat_send
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int SEND_DEPTH = 2,
    parameter int SLOT_W     = DATBUF_W + 1
) (
    input logic     clk,
    input logic     rst_n,
    input node_id_t strap_node_id,

    // Trackers
    input  logic                           trk_dat_send_valid,
    input  trk_dat_send_t                  trk_dat_send,
    output logic                           dat_trk_send_ready,
    // Memory beat that streams to DAT out, with its header
    input  logic                           r_to_out,
    // The routing fields of the header are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  trk_dat_rhdr_t                  r_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  dbid_t                          r_dbid,
    input  logic                           r_data_id,
    input  resp_err_e                      r_err,
    input  logic          [AXI_DATA_W-1:0] r_data,
    output logic                           r_out_taken,

    // Line store
    output logic              send_read_valid,
    output logic [SLOT_W-1:0] send_read_slot,
    input  logic              send_read_grant,
    input  logic [  BE_W-1:0] send_read_be,
    input  logic [DATA_W-1:0] read_data,

    // Line use, released when the last beat leaves
    output logic                send_push,
    output logic                send_release,
    output logic [DATBUF_W-1:0] send_release_line,

    // DAT out
    output logic      dat_out_valid,
    input  logic      dat_out_ready,
    output dat_flit_t dat_out_flit,

    // Arbitration state for the bound checker
    output logic send_valid,
    output logic out_fire,
    output logic out_sel_r
);

  // Header and byte valids of the beat in the output register
  typedef struct packed {
    logic [DATBUF_W-1:0] line;
    node_id_t            tgt_id;
    txn_id_t             txn_id;
    dbid_t               dbid;
    cstate_e             resp;
    resp_err_e           err;
    logic                data_id;
    logic [BE_W-1:0]     be;
  } send_beat_t;

  // free_line takes effect when the send is accepted, not at the head
  // verilator lint_off UNUSEDSIGNAL
  trk_dat_send_t              send_head;
  // verilator lint_on UNUSEDSIGNAL

  logic                       queue_valid;
  logic                       send_pop;
  logic                       read_beat_q;
  logic                       send_taken;
  logic                       arrive_q;
  logic                       hold_q;
  send_beat_t                 beat_q;
  logic          [DATA_W-1:0] hold_data_q;
  logic          [DATA_W-1:0] send_data;
  logic                       last_send_q;
  logic                       lock_q;
  logic                       lock_r_q;
  logic                       choose_r;

  // ==========================================================================
  // Send queue
  // ==========================================================================

  // Per-line counts stand in for the occupancy
  /* verilator lint_off PINCONNECTEMPTY */
  mhn_fifo #(
      .WIDTH($bits(trk_dat_send_t)),
      .DEPTH(SEND_DEPTH)
  ) u_send_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(trk_dat_send_valid),
      .push_ready(dat_trk_send_ready),
      .push_data (trk_dat_send),
      .pop_valid (queue_valid),
      .pop_ready (send_pop),
      .pop_data  (send_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_push         = trk_dat_send_valid && dat_trk_send_ready;

  // ==========================================================================
  // Store reads
  // ==========================================================================

  // A beat is read only when the output register will be free for it. The
  // header goes with the beat, so the send leaves the queue once its last
  // beat is read, and the line stays in use until that beat leaves.
  assign send_read_valid   = queue_valid && (!send_valid || send_taken);
  assign send_read_slot    = {send_head.line, read_beat_q};
  assign send_pop          = send_read_grant && read_beat_q;
  assign send_release      = send_taken && beat_q.data_id;
  assign send_release_line = beat_q.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= 1'b0;
    end else if (send_read_grant) begin
      read_beat_q <= !read_beat_q;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // A beat is shown from the store in the cycle after its read and from the
  // hold register while it waits, so the store can serve other reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
      hold_q   <= 1'b0;
    end else begin
      arrive_q <= send_read_grant;
      hold_q   <= send_valid && !send_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (send_read_grant) begin
      beat_q.line    <= send_head.line;
      beat_q.tgt_id  <= send_head.tgt_id;
      beat_q.txn_id  <= send_head.txn_id;
      beat_q.dbid    <= send_head.dbid;
      beat_q.resp    <= send_head.resp;
      beat_q.err     <= send_head.err;
      beat_q.data_id <= read_beat_q;
      beat_q.be      <= send_read_be;
    end
    if (arrive_q && !send_taken) begin
      hold_data_q <= read_data;
    end
  end

  assign send_valid    = arrive_q || hold_q;
  assign send_data     = hold_q ? hold_data_q : read_data;

  // ==========================================================================
  // DAT out
  // ==========================================================================

  // A source shown and not taken stays chosen, and R beats and buffer sends
  // alternate when both wait
  assign choose_r      = r_to_out && (!send_valid || last_send_q);
  assign out_sel_r     = lock_q ? lock_r_q : choose_r;
  assign dat_out_valid = out_sel_r ? r_to_out : send_valid;
  assign out_fire      = dat_out_valid && dat_out_ready;
  assign r_out_taken   = out_fire && out_sel_r;
  assign send_taken    = out_fire && !out_sel_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q      <= 1'b0;
      lock_r_q    <= 1'b0;
      last_send_q <= 1'b0;
    end else begin
      lock_q   <= dat_out_valid && !dat_out_ready;
      lock_r_q <= out_sel_r;
      if (out_fire) begin
        last_send_q <= !out_sel_r;
      end
    end
  end

  always_comb begin
    dat_out_flit        = '0;
    dat_out_flit.src_id = strap_node_id;
    dat_out_flit.opcode = DAT_COMP_DATA;
    if (out_sel_r) begin
      dat_out_flit.tgt_id  = r_hdr.tgt_id;
      dat_out_flit.txn_id  = r_hdr.txn_id;
      dat_out_flit.dbid    = r_dbid;
      dat_out_flit.resp    = r_hdr.resp;
      dat_out_flit.err     = r_err;
      dat_out_flit.data_id = r_data_id;
      dat_out_flit.be      = '1;
      dat_out_flit.data    = r_data;
    end else begin
      dat_out_flit.tgt_id  = beat_q.tgt_id;
      dat_out_flit.txn_id  = beat_q.txn_id;
      dat_out_flit.dbid    = beat_q.dbid;
      dat_out_flit.resp    = beat_q.resp;
      dat_out_flit.err     = beat_q.err;
      dat_out_flit.data_id = beat_q.data_id;
      dat_out_flit.be      = beat_q.be;
      dat_out_flit.data    = send_data;
    end
    dat_out_flit.pass_dirty = (dat_out_flit.resp == ST_UD);
  end

endmodule
