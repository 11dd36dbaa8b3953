// ============================================================================
// mhn_dir_chk.sv : Assertions bound to the directory pipeline
// ============================================================================

module mhn_dir_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                trk_dir_req_valid,
    input trk_dir_req_t                        trk_dir_req,
    input logic                                dir_trk_req_ready,
    input logic                                trk_dir_kill,
    input logic                                dir_trk_rsp_valid,
    input dir_trk_rsp_t                        dir_trk_rsp,
    input logic                                dir_binv_start_valid,
    input dir_binv_start_t                     dir_binv_start,
    input logic            [     NUM_BINV-1:0] binv_dir_busy,
    input logic                                dir_csr_vic_hit,
    input logic                                dir_csr_binv_ovf,
    input logic                                dir_csr_binv_other,
    input logic                                dir_csr_scrub_done,
    input logic                                dir_csr_ecc_valid,
    input dir_ecc_log_t                        dir_csr_ecc,
    input logic                                valid_d0,
    input logic                                valid_d1,
    input logic                                valid_d2,
    input logic                                valid_d3,
    input logic                                valid_d4,
    input dir_stage_op_t                       op_d0,
    input dir_stage_op_t                       op_d1,
    input dir_stage_op_t                       op_d2,
    input dir_stage_op_t                       op_d3,
    input set_idx_t                            set_d4,
    input logic                                corrected_d2,
    input logic                                corrected_d3,
    input logic                                retry_d2,
    input logic                                advance_d2,
    input logic                                row_write_d3,
    input logic                                cancel_d1,
    input logic                                cancel_valid_q,
    input dir_stage_op_t                       cancel_op_q,
    input logic            [NUM_DIR_BANKS-1:0] bank_read,
    input logic            [NUM_DIR_BANKS-1:0] bank_write,
    input logic            [     NUM_WAYS-1:0] hit_ways_d2,
    input logic                                report_valid,
    input logic                                report_active_valid,
    input logic                                report_active_last,
    input logic                                report_queued_valid,
    input logic                                report_queue_push,
    input logic                                report_queue_push_ready,
    input logic                                csr_dir_purge_valid,
    input logic                                dir_csr_purge_ready,
    input logic                                dir_csr_purge_done,
    input logic                                purge_accept,
    input logic                                purge_d0,
    input logic                                purge_d3,
    input logic            [     NUM_WAYS-1:0] pinned_ways_d3,
    input dir_data_row_t                       new_row_d3,
    input logic                                dir_trk_lost_valid,
    input dir_ecc_log_t                        dir_trk_lost,
    input retire_mask_t                        dir_csr_retire_valid,
    input logic                                dir_csr_retire_ovf
);

  localparam int PurgeWaitLimit = 128;

  // ==========================================================================
  // Reset and scrub
  // ==========================================================================

  a_outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dir_trk_req_ready && !dir_trk_rsp_valid &&
      !dir_csr_ecc_valid && !dir_csr_scrub_done);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        dir_trk_req_ready,
        dir_trk_rsp_valid,
        dir_csr_ecc_valid,
        dir_csr_scrub_done,
        dir_binv_start_valid,
        dir_csr_vic_hit,
        dir_csr_binv_ovf,
        dir_csr_binv_other,
        dir_csr_purge_ready,
        dir_csr_purge_done,
        dir_trk_lost_valid,
        dir_csr_retire_valid,
        dir_csr_retire_ovf
      }
  ));

  a_ready_after_scrub :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !dir_csr_scrub_done |-> !dir_trk_req_ready);

  a_scrub_pipeline_empty :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !dir_csr_scrub_done |->
      !valid_d0 && !valid_d1 && !valid_d2 && !valid_d3 && !valid_d4 && !cancel_valid_q);

  a_scrub_done_holds :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_scrub_done |=> dir_csr_scrub_done);

  // ==========================================================================
  // Tracker port
  // ==========================================================================

  // Purges arrive on their own port
  a_supported_op :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dir_req_valid |-> (trk_dir_req.op != DIR_OP_PURGE));

  a_request_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_dir_req_valid |-> !$isunknown(
      trk_dir_req
  ));

  a_kill_after_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_dir_kill |-> valid_d0 && !purge_d0);

  a_response_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_trk_rsp_valid |-> !$isunknown(
      {dir_trk_rsp.result, dir_trk_rsp.hit, dir_trk_rsp.loc}
  ));

  a_cleared_answers_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid |-> ((dir_trk_rsp.result == DIR_RES_CLEARED) == (op_d3.op == DIR_OP_CLEAR)));

  // A victim hit parks only when its promotion needs a way back-invalidated
  a_park_is_miss :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_PARK) |->
      (!dir_trk_rsp.hit || dir_trk_rsp.vic_hit) && !dir_trk_rsp.loc.valid &&
      (dir_trk_rsp.flow.next.fmt != FMT_INV));

  a_wait_is_hit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_WAIT) |->
      dir_trk_rsp.hit && !dir_trk_rsp.loc.valid && binv_dir_busy[dir_trk_rsp.slot]);

  a_location_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result != DIR_RES_CLEARED) |-> dir_trk_rsp.loc.valid ==
      ((dir_trk_rsp.result == DIR_RES_DONE) && (dir_trk_rsp.flow.next.fmt != FMT_INV)));

  a_cleared_location :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED) |-> dir_trk_rsp.loc.valid);

  a_vic_hit_is_hit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && dir_trk_rsp.vic_hit |-> dir_trk_rsp.hit);

  // ==========================================================================
  // Back-invalidation start
  // ==========================================================================

  a_start_in_d3 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_PARK) &&
      dir_trk_rsp.binv_owner && (dir_trk_rsp.slot == dir_binv_start.slot));

  a_owner_has_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_PARK) && dir_trk_rsp.binv_owner |->
      dir_binv_start_valid);

  a_start_slot_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> !binv_dir_busy[dir_binv_start.slot]);

  a_start_payload :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> dir_binv_start.loc.valid && dir_binv_start.owner_valid &&
      (dir_binv_start.owner == op_d3.trk) && (dir_binv_start.loc.in_vic == !dir_binv_start.in_place) &&
      (dir_binv_start.state.fmt != FMT_INV) && !$isunknown(
      dir_binv_start
  ));

  a_start_counted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (int'(dir_csr_binv_ovf) + int'(dir_csr_binv_other)) == int'(dir_binv_start_valid));

  a_start_cause :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_binv_start_valid |-> (dir_csr_binv_other == dir_binv_start.in_place));

  a_vic_hit_counted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_csr_vic_hit |-> dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
      dir_trk_rsp.vic_hit);

  a_miss_prior_invalid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && !dir_trk_rsp.hit |-> (dir_trk_rsp.prior.fmt == FMT_INV));

  a_response_from_d3 :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid |-> (dir_trk_rsp.trk == op_d3.trk));

  // Accepted operations that are neither killed nor answered yet
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(trk_dir_req_valid && dir_trk_req_ready) -
          int'(trk_dir_kill) - int'(dir_trk_rsp_valid) + int'(purge_accept) -
          int'(dir_csr_purge_done);
    end
  end

  // A cancelled operation is still outstanding while it waits to go again
  a_outstanding_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (outstanding >= 0) && (outstanding <= 5));

  a_outstanding_matches_stages :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      outstanding == (int'(valid_d0) + int'(valid_d1) + int'(valid_d2) + int'(valid_d3) +
      int'(cancel_valid_q)));

  a_replay_is_lookup :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_REPLAY) |->
      ((op_d3.op == DIR_OP_LOOKUP) || (op_d3.op == DIR_OP_REINSTALL)) && !dir_binv_start_valid &&
      !dir_csr_vic_hit && (!row_write_d3 || corrected_d3));

  // ==========================================================================
  // Pipeline occupancy
  // ==========================================================================

  // Every row that leaves a macro is taken by D2, or its operation is
  // cancelled and goes again
  a_read_row_landing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_d1 |-> (!valid_d2 || advance_d2) != cancel_d1);

  a_second_pass_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) corrected_d2 |-> !retry_d2);

  a_cancel_resent :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cancel_d1 |=> cancel_valid_q ##1 valid_d0 && (op_d0 == $past(
      cancel_op_q
  )));

  // The cancelled operation goes again with no check, so the slot it takes
  // must be free of writes and of other accepts
  a_cancel_slot_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cancel_valid_q |-> !valid_d3 && !dir_trk_req_ready && !dir_csr_purge_ready);

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (bank_read & bank_write) == '0);

  a_write_first_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d4 |-> bank_write[set_bank(
      set_d4
  )]);

  // No forwarding: a set is never read while an earlier operation on it is unwritten
  a_same_set_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d0 |-> !(valid_d1 && (line_set(
      op_d1.line
  ) == line_set(
      op_d0.line
  ))) && !(valid_d2 && (line_set(
      op_d2.line
  ) == line_set(
      op_d0.line
  ))) && !(valid_d3 && (line_set(
      op_d3.line
  ) == line_set(
      op_d0.line
  ))) && !(valid_d4 && (set_d4 == line_set(
      op_d0.line
  ))));

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) advance_d2 |-> $onehot0(
      hit_ways_d2
  ));

  // ==========================================================================
  // Uncorrectable reports
  // ==========================================================================

  a_report_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      report_queue_push |-> report_queue_push_ready);

  a_report_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) report_queued_valid |-> report_active_valid);

  a_report_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_ecc_valid |-> !$isunknown(
      dir_csr_ecc
  ));

  a_report_only_slow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) report_valid |-> corrected_d3);

  // ==========================================================================
  // Purge port
  // ==========================================================================

  a_one_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !(purge_accept && trk_dir_req_valid && dir_trk_req_ready));
  a_purge_accept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge_accept == (csr_dir_purge_valid && dir_csr_purge_ready));
  a_purge_no_response :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_d3 |-> !dir_trk_rsp_valid &&
      dir_csr_purge_done && row_write_d3 && !dir_binv_start_valid);
  a_purge_ready_low_in_scrub :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !dir_csr_scrub_done |-> !dir_csr_purge_ready);

  // The guaranteed share bounds the wait of a purge under any tracker load
  int purge_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_wait <= 0;
    end else if (!csr_dir_purge_valid || purge_accept) begin
      purge_wait <= 0;
    end else begin
      purge_wait <= purge_wait + 1;
    end
  end

  a_purge_wait_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_wait < PurgeWaitLimit);

  // Every unpinned way of the purged row is clear of the core
  logic purge_row_clean;

  always_comb begin
    purge_row_clean = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (!pinned_ways_d3[way] && shr_lists_ptr(
              {new_row_d3.entries[way].fmt, new_row_d3.entries[way].sharers}, info_core(op_d3.info)
          )) begin
        purge_row_clean = 1'b0;
      end
    end
  end

  a_purge_row_clean :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_d3 |-> purge_row_clean);

  // ==========================================================================
  // Lost entries and retire table
  // ==========================================================================

  a_lost_then_report :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_lost_valid |=> dir_csr_ecc_valid && (dir_csr_ecc == $past(
      dir_trk_lost
  )));
  a_report_after_lost :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_ecc_valid |-> $past(
      dir_trk_lost_valid
  ));
  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_csr_retire_ovf |-> dir_csr_ecc_valid && (&dir_csr_retire_valid));
  a_lost_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {dir_trk_lost_valid, dir_csr_retire_ovf, dir_csr_purge_ready, dir_csr_purge_done}
  ));

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_purge_under_load :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_accept && trk_dir_req_valid);
  c_reinstall_done :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (op_d3.op == DIR_OP_REINSTALL) && (dir_trk_rsp.result == DIR_RES_DONE));
  c_reinstall_park :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (op_d3.op == DIR_OP_REINSTALL) && (dir_trk_rsp.result == DIR_RES_PARK));
  c_retire_overflow :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_retire_ovf);

  c_second_pass :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) retry_d2);
  c_cancel :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) cancel_d1);
  c_replay :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_REPLAY));
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d0 && valid_d1 && valid_d2);
  c_park :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_PARK));
  c_kill :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) trk_dir_kill);
  c_report_queued :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) report_queued_valid);
  c_wait :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_WAIT));
  c_cleared :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED));
  c_start_in_place :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_binv_other);
  c_start_entry :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_binv_ovf);

endmodule

bind mhn_dir mhn_dir_chk u_mhn_dir_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trk_dir_req_valid      (trk_dir_req_valid),
    .trk_dir_req            (trk_dir_req),
    .dir_trk_req_ready      (dir_trk_req_ready),
    .trk_dir_kill           (trk_dir_kill),
    .dir_trk_rsp_valid      (dir_trk_rsp_valid),
    .dir_trk_rsp            (dir_trk_rsp),
    .dir_binv_start_valid   (dir_binv_start_valid),
    .dir_binv_start         (dir_binv_start),
    .binv_dir_busy          (binv_dir_busy),
    .dir_csr_vic_hit        (dir_csr_vic_hit),
    .dir_csr_binv_ovf       (dir_csr_binv_ovf),
    .dir_csr_binv_other     (dir_csr_binv_other),
    .dir_csr_scrub_done     (dir_csr_scrub_done),
    .dir_csr_ecc_valid      (dir_csr_ecc_valid),
    .dir_csr_ecc            (dir_csr_ecc),
    .valid_d0               (valid_d0),
    .valid_d1               (valid_d1),
    .valid_d2               (valid_d2),
    .valid_d3               (valid_d3),
    .valid_d4               (valid_d4),
    .op_d0                  (op_d0),
    .op_d1                  (op_d1),
    .op_d2                  (op_d2),
    .op_d3                  (op_d3),
    .set_d4                 (set_d4),
    .corrected_d2           (corrected_d2),
    .corrected_d3           (corrected_d3),
    .retry_d2               (retry_d2),
    .advance_d2             (advance_d2),
    .row_write_d3           (row_write_d3),
    .cancel_d1              (cancel_d1),
    .cancel_valid_q         (cancel_valid_q),
    .cancel_op_q            (cancel_op_q),
    .bank_read              (bank_read),
    .bank_write             (bank_write),
    .hit_ways_d2            (u_lookup.hit_ways),
    .report_valid           (u_retire.report_valid),
    .report_active_valid    (u_retire.active_valid),
    .report_active_last     (u_retire.active_last),
    .report_queued_valid    (u_retire.queued_valid),
    .report_queue_push      (u_retire.queue_push),
    .report_queue_push_ready(u_retire.queue_push_ready),
    .csr_dir_purge_valid    (csr_dir_purge_valid),
    .dir_csr_purge_ready    (dir_csr_purge_ready),
    .dir_csr_purge_done     (dir_csr_purge_done),
    .purge_accept           (purge_accept),
    .purge_d0               (purge_d0),
    .purge_d3               (purge_d3),
    .pinned_ways_d3         (pinned_ways_d3),
    .new_row_d3             (new_row_d3),
    .dir_trk_lost_valid     (dir_trk_lost_valid),
    .dir_trk_lost           (dir_trk_lost),
    .dir_csr_retire_valid   (dir_csr_retire_valid),
    .dir_csr_retire_ovf     (dir_csr_retire_ovf)
);
