// ============================================================================
// mhn_cov_dat.sv : Line store cover points of the data buffer
// ============================================================================

module mhn_cov_dat (
    input logic clk,
    input logic rst_n,

    input logic in_accept,
    input logic r_head_buffer,
    input logic r_to_buffer,
    input logic amo_write_valid,
    input logic amo_write_ready,
    input logic w_read_valid,
    input logic send_read_valid,
    input logic amo_read_valid,
    input logic w_hold,
    input logic send_valid,
    input logic send_hold,
    input logic out_sel_r,
    input logic dat_out_ready,
    input logic trk_dat_amo_valid,
    input logic dat_trk_amo_ready,
    input logic amo_take,
    input logic dat_trk_amo_done_valid
);

  // ==========================================================================
  // Write port
  // ==========================================================================

  c_r_behind_in :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) r_head_buffer && in_accept);

  c_amo_write_behind_in :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_write_valid && !amo_write_ready && in_accept);

  c_amo_write_behind_r :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_write_valid && !amo_write_ready && !in_accept && r_to_buffer);

  // ==========================================================================
  // Read port
  // ==========================================================================

  c_read_three_readers :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      w_read_valid && send_read_valid && amo_read_valid);

  // ==========================================================================
  // Output registers
  // ==========================================================================

  // The W hold register fills only while WREADY is low. A buffer beat also
  // waits while an R beat holds DAT out, so only one that DAT out refused
  // counts as stalled.
  logic out_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stall_q <= 1'b0;
    end else begin
      out_stall_q <= send_valid && !out_sel_r && !dat_out_ready;
    end
  end

  c_w_beat_held :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) w_hold);

  c_out_beat_held :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) send_hold && out_stall_q);

  // ==========================================================================
  // Atomic runs
  // ==========================================================================

  // A run is open from its take to its done pulse
  logic run_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else if (amo_take) begin
      run_open_q <= 1'b1;
    end else if (dat_trk_amo_done_valid) begin
      run_open_q <= 1'b0;
    end
  end

  c_run_waits :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid && !dat_trk_amo_ready && run_open_q);

  // Ready rises with the done pulse of the run before, so a take in that
  // cycle is a take in the first cycle of the next free window
  c_run_next_window :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) amo_take && dat_trk_amo_done_valid);

endmodule

bind mhn_dat mhn_cov_dat u_mhn_cov_dat (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .in_accept             (in_accept),
    .r_head_buffer         (r_head_buffer),
    .r_to_buffer           (r_to_buffer),
    .amo_write_valid       (amo_write_valid),
    .amo_write_ready       (amo_write_ready),
    .w_read_valid          (w_read_valid),
    .send_read_valid       (send_read_valid),
    .amo_read_valid        (amo_read_valid),
    .w_hold                (u_write.hold_q),
    .send_valid            (send_valid),
    .send_hold             (u_send.hold_q),
    .out_sel_r             (out_sel_r),
    .dat_out_ready         (dat_out_ready),
    .trk_dat_amo_valid     (trk_dat_amo_valid),
    .dat_trk_amo_ready     (dat_trk_amo_ready),
    .amo_take              (amo_take),
    .dat_trk_amo_done_valid(dat_trk_amo_done_valid)
);
