// ============================================================================
// mhn_trk_wake.sv : Wake events of parked and waiting trackers
// ============================================================================

module mhn_trk_wake
  import mhn_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Directory answers
    input logic      dir_rsp_valid,
    input dir_res_e  dir_rsp_result,
    input logic      dir_rsp_hit,
    input logic      dir_rsp_loc_valid,
    input logic      dir_rsp_vic_hit,
    input binv_idx_t dir_rsp_slot,
    input logic      dir_done,

    // Lock drops and moves
    input logic [NUM_TRK-1:0] entry_lock_dropped,
    input logic               ack_lock_dropped,
    input logic               ack_lock_moved,

    // Events to the trackers
    output logic                dir_cleared,
    output logic                wake_q,
    output logic [NUM_BINV-1:0] cleared_q,
    output logic [NUM_BINV-1:0] cleared_recent
);

  localparam int WakeWindow = 3;

  logic                dir_freed;
  logic                wake_now;
  logic [NUM_BINV-1:0] cleared_now;
  logic [NUM_BINV-1:0] cleared_history[WakeWindow];

  assign dir_cleared = dir_rsp_valid && (dir_rsp_result == DIR_RES_CLEARED);

  // A DONE that leaves its line INV after a hit, or that moves a victim
  // entry, frees a location without any lock drop, so it wakes as well
  assign dir_freed = dir_done && ((dir_rsp_hit && !dir_rsp_loc_valid) || dir_rsp_vic_hit);
  assign wake_now = dir_cleared || dir_freed || (|entry_lock_dropped) || ack_lock_dropped ||
      ack_lock_moved;

  always_comb begin
    cleared_now = '0;
    cleared_now[dir_rsp_slot] = dir_cleared;
  end

  // Each tracker notes the wake events since its lookup was accepted. A WAIT
  // names a slot that D1 saw pinned on the lookup's own set, whose clear is
  // ordered with the lookup, so a short history of CLEARED slots suffices.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q    <= 1'b0;
      cleared_q <= '0;
      for (int age = 0; age < WakeWindow; age++) begin
        cleared_history[age] <= '0;
      end
    end else begin
      wake_q             <= wake_now;
      cleared_q          <= cleared_now;
      cleared_history[0] <= cleared_q;
      for (int age = 1; age < WakeWindow; age++) begin
        cleared_history[age] <= cleared_history[age-1];
      end
    end
  end

  always_comb begin
    cleared_recent = '0;
    for (int age = 0; age < WakeWindow; age++) begin
      cleared_recent = cleared_recent | cleared_history[age];
    end
  end

endmodule
