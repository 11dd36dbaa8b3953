// ============================================================================
// mhn_trk_reinstall.sv : Re-install of one tracker's lost entry
// ============================================================================

module mhn_trk_reinstall
  import mhn_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker
    input logic alloc_valid,
    input logic handed_over,
    input logic stream_claimed,
    input logic in_flow,
    input logic stash_no_reinstall,
    input loc_t loc,

    // Lost entries
    input logic         lost_valid,
    input dir_ecc_log_t lost,
    input set_idx_t     own_set,

    // Directory answers
    input logic      lookup_accepted,
    input logic      dir_done,
    input logic      dir_park,
    input logic      dir_wait,
    input logic      dir_cleared,
    input logic      dir_replay,
    input logic      dir_binv_owner,
    input binv_idx_t dir_slot,

    // Wake events
    input logic                     woken,
    input logic                     wake_event,
    input logic      [NUM_BINV-1:0] cleared_event,
    input logic      [NUM_BINV-1:0] cleared_recent,
    input binv_idx_t                wait_slot,

    // State
    output trk_reinstall_e reinstall,
    output logic           reinstall_idle,
    output logic           reinstall_owed,
    output logic           streaming
);

  // ==========================================================================
  // State machine
  // ==========================================================================

  trk_reinstall_e reinstall_q;
  trk_reinstall_e reinstall_next;
  logic           lost_hit;

  // A lock on a way that the directory found uncorrectable has lost its
  // entry. The state that the lookup wrote is placed again before the tracker
  // completes, and the answers are handled as for a lookup.
  assign lost_hit = lost_valid && in_flow && !stash_no_reinstall && loc.valid && !loc.in_vic &&
      (WAY_W'(loc.index) == lost.way) && (own_set == lost.set);
  assign reinstall_idle = (reinstall_q == RI_IDLE) && !lost_hit;

  always_comb begin
    reinstall_next = reinstall_q;
    unique case (reinstall_q)
      RI_IDLE: begin
        if (lost_hit) begin
          reinstall_next = RI_WANT;
        end
      end
      RI_WANT: begin
        if (lookup_accepted) begin
          reinstall_next = RI_DIR;
        end
      end
      RI_DIR: begin
        if (dir_done) begin
          reinstall_next = RI_IDLE;
        end else if (dir_park && dir_binv_owner) begin
          reinstall_next = RI_OWNER;
        end else if (dir_park) begin
          reinstall_next = (woken || wake_event) ? RI_WANT : RI_RETRY;
        end else if (dir_wait) begin
          reinstall_next = (cleared_recent[dir_slot] || cleared_event[dir_slot]) ? RI_WANT :
              RI_SLOT;
        end else if (dir_replay) begin
          reinstall_next = RI_WANT;
        end
      end
      RI_OWNER: begin
        if (dir_cleared) begin
          reinstall_next = RI_WANT;
        end
      end
      RI_RETRY: begin
        if (wake_event) begin
          reinstall_next = RI_WANT;
        end
      end
      RI_SLOT: begin
        if (cleared_event[wait_slot]) begin
          reinstall_next = RI_WANT;
        end
      end
      default: reinstall_next = RI_IDLE;
    endcase
    if (alloc_valid || handed_over) begin
      reinstall_next = RI_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinstall_q <= RI_IDLE;
    end else begin
      reinstall_q <= reinstall_next;
    end
  end

  // ==========================================================================
  // Streamed CompData
  // ==========================================================================

  // A loss between the two beats of a streamed CompData is not sent to the
  // port. The debt goes to the CompAck entry at the last beat, which the
  // tracker cannot hold back.
  logic streaming_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
    end else if (alloc_valid || handed_over) begin
      streaming_q <= 1'b0;
    end else if (stream_claimed) begin
      streaming_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign reinstall      = reinstall_q;
  assign reinstall_owed = (reinstall_q == RI_WANT);
  assign streaming      = streaming_q;

endmodule
