// ============================================================================
// mhn_trk_stash.sv : Stash offer and answer of one tracker
// ============================================================================

module mhn_trk_stash
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker
    input logic       alloc_valid,
    input logic       finish,
    input trk_phase_e phase,
    input req_op_e    opcode,
    input state_t     state,
    input logic       comp_done,
    input logic       reinstall_idle,

    // Offer and answer
    input  logic     offer_taken,
    input  logic     answer_valid,
    input  logic     answer_accept,
    output logic     offer_want,
    output core_id_t tgt,
    output logic     accept_now,
    output logic     once_decline,

    // Second directory operation
    input  logic     lookup_accepted,
    input  logic     dir_rsp_valid,
    input  dir_res_e dir_result,
    output logic     evict_want,
    output logic     evict_answer,

    // Flow control
    output logic write_live,
    output logic write_hold,
    output logic finish_hold,
    output logic no_reinstall
);

  // ==========================================================================
  // Stage
  // ==========================================================================

  typedef enum logic [2:0] {
    SS_IDLE       = 3'h0,
    SS_OPEN       = 3'h1,
    SS_ACCEPTED   = 3'h2,
    SS_EVICT_WANT = 3'h3,
    SS_EVICT_DIR  = 3'h4,
    SS_EVICT_DONE = 3'h5
  } stash_stage_e;

  stash_stage_e stage_q;
  stash_stage_e stage_next;
  // verilator lint_off UNUSEDSIGNAL
  // The offset is an atomic's only
  trk_amo_t     request_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic         in_flow;
  logic         once_live;
  logic         declined;
  logic         purged;
  logic         evicting;

  assign in_flow        = (phase == PH_FLOW);
  assign once_live      = (phase == PH_STASH) && op_is_stash_once(opcode);
  assign write_live     = in_flow && op_is_stash_write(opcode);
  assign request_fields = trk_amo_t'(state[$bits(trk_amo_t)-1:0]);

  // Target from the request fields until the lookup, then from EX(t). A
  // purge of t clears only the format, so the pointer still names t.
  assign tgt = write_live ? shr_ptr(state.sharers, 0) :
      req_stash_tgt(request_fields.size, request_fields.amo_op);
  assign purged = write_live && (state.fmt != FMT_EX);

  // ==========================================================================
  // Offer and answer
  // ==========================================================================

  assign offer_want   = (stage_q == SS_IDLE) && comp_done && (once_live || (write_live && !purged));
  assign accept_now   = answer_valid && answer_accept && (stage_q == SS_OPEN);
  assign declined     = answer_valid && !answer_accept && (stage_q == SS_OPEN);
  assign once_decline = declined && once_live;

  // ==========================================================================
  // Second directory operation
  // ==========================================================================

  // The Evict of t never needs room, so every answer but DONE sends it again
  assign evict_want   = (stage_q == SS_EVICT_WANT) && reinstall_idle;
  assign evicting     = (stage_q == SS_EVICT_WANT) || (stage_q == SS_EVICT_DIR) ||
      (stage_q == SS_EVICT_DONE);
  assign evict_answer = (stage_q == SS_EVICT_DIR) && dir_rsp_valid;

  always_comb begin
    stage_next = stage_q;
    unique case (stage_q)
      SS_IDLE: begin
        if (offer_taken) begin
          stage_next = SS_OPEN;
        end else if (write_live && purged && comp_done) begin
          stage_next = SS_EVICT_WANT;
        end
      end
      SS_OPEN: begin
        if (accept_now) begin
          stage_next = SS_ACCEPTED;
        end else if (declined) begin
          stage_next = write_live ? SS_EVICT_WANT : SS_IDLE;
        end
      end
      SS_EVICT_WANT: begin
        if (lookup_accepted && evict_want) begin
          stage_next = SS_EVICT_DIR;
        end
      end
      SS_EVICT_DIR: begin
        if (dir_rsp_valid) begin
          stage_next = (dir_result == DIR_RES_DONE) ? SS_EVICT_DONE : SS_EVICT_WANT;
        end
      end
      SS_ACCEPTED, SS_EVICT_DONE: ;
      default: stage_next = SS_IDLE;
    endcase
    if (alloc_valid || finish) begin
      stage_next = SS_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= SS_IDLE;
    end else begin
      stage_q <= stage_next;
    end
  end

  // ==========================================================================
  // Flow control
  // ==========================================================================

  // WriteUniqueFullStash keeps its line out of memory until the answer, and
  // a write stash completes as a read once accepted or after its Evict
  assign write_hold   = write_live && (opcode == REQ_WRITE_UNIQUE_FULL_STASH) && !evicting;
  assign finish_hold  = write_live && (stage_q != SS_ACCEPTED) && (stage_q != SS_EVICT_DONE);
  assign no_reinstall = write_live && evicting;

endmodule
