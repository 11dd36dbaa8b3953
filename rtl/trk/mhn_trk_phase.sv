// ============================================================================
// mhn_trk_phase.sv : Phase of one tracker
// ============================================================================

module mhn_trk_phase
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation and ordering
    input logic    alloc_valid,
    input req_op_e alloc_opcode,
    input logic    alloc_chained,
    input logic    alloc_lookup_accepted,
    input logic    haz_woken,

    // Tracker
    input req_op_e opcode,
    input logic    stash_accept,
    input logic    once_decline,
    input logic    release_now,
    input logic    handed_over,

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

    output trk_phase_e phase
);

  // ==========================================================================
  // Phase
  // ==========================================================================

  trk_phase_e phase_q;
  trk_phase_e phase_next;

  always_comb begin
    phase_next = phase_q;
    unique case (phase_q)
      PH_IDLE: begin
        if (alloc_valid) begin
          if (alloc_chained) begin
            phase_next = PH_CHAINED;
          end else if (op_is_stash_once(alloc_opcode)) begin
            phase_next = PH_STASH;
          end else if (alloc_lookup_accepted) begin
            phase_next = PH_DIR;
          end else begin
            phase_next = PH_LOOKUP_NEW;
          end
        end
      end
      PH_CHAINED: begin
        if (haz_woken) begin
          phase_next = op_is_stash_once(opcode) ? PH_STASH : PH_LOOKUP_WOKEN;
        end
      end
      // A StashOnce holds nothing until its target accepts, and then looks
      // up with the priority of a woken tracker
      PH_STASH: begin
        if (stash_accept) begin
          phase_next = PH_LOOKUP_WOKEN;
        end else if (once_decline) begin
          phase_next = PH_IDLE;
        end
      end
      PH_LOOKUP_NEW, PH_LOOKUP_WOKEN, PH_LOOKUP_REPLAY: begin
        if (lookup_accepted) begin
          phase_next = PH_DIR;
        end
      end
      // A wake event after the lookup was accepted, or a recent CLEARED of
      // the named slot, may not have been seen by the decision
      PH_DIR: begin
        if (dir_done) begin
          phase_next = PH_FLOW;
        end else if (dir_park && dir_binv_owner) begin
          phase_next = PH_PARK_OWNER;
        end else if (dir_park) begin
          phase_next = (woken || wake_event) ? PH_LOOKUP_REPLAY : PH_PARK_RETRY;
        end else if (dir_wait) begin
          phase_next = (cleared_recent[dir_slot] || cleared_event[dir_slot]) ? PH_LOOKUP_REPLAY :
              PH_WAIT_SLOT;
        end else if (dir_replay) begin
          phase_next = PH_LOOKUP_REPLAY;
        end
      end
      PH_PARK_OWNER: begin
        if (dir_cleared) begin
          phase_next = PH_LOOKUP_REPLAY;
        end
      end
      PH_PARK_RETRY: begin
        if (wake_event) begin
          phase_next = PH_LOOKUP_REPLAY;
        end
      end
      PH_WAIT_SLOT: begin
        if (cleared_event[wait_slot]) begin
          phase_next = PH_LOOKUP_REPLAY;
        end
      end
      PH_FLOW: begin
        if (release_now || handed_over) begin
          phase_next = PH_IDLE;
        end
      end
      default: phase_next = PH_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
    end else begin
      phase_q <= phase_next;
    end
  end

  assign phase = phase_q;

endmodule
