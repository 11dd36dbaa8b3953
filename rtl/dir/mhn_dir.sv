// ============================================================================
// mhn_dir.sv : Directory pipeline of the home-node slice
// ============================================================================

module mhn_dir
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tracker port
    input  logic         trk_dir_req_valid,
    input  trk_dir_req_t trk_dir_req,
    output logic         dir_trk_req_ready,
    input  logic         trk_dir_kill,
    output logic         dir_trk_rsp_valid,
    output dir_trk_rsp_t dir_trk_rsp,
    input  trk_lock_t    trk_dir_lock     [NUM_LOCK],

    // Back-invalidation
    output logic                           dir_binv_start_valid,
    output dir_binv_start_t                dir_binv_start,
    input  logic            [NUM_BINV-1:0] binv_dir_busy,
    input  binv_pin_t                      binv_dir_pin        [NUM_BINV],

    // Registers
    input  logic         csr_dir_victim_enable,
    output logic         dir_csr_scrub_done,
    output logic         dir_csr_ecc_valid,
    output dir_ecc_log_t dir_csr_ecc,
    output logic         dir_csr_vic_hit,
    output logic         dir_csr_binv_ovf,
    output logic         dir_csr_binv_other,

    // Lost entries
    output logic         dir_trk_lost_valid,
    output dir_ecc_log_t dir_trk_lost,

    // Purge port
    input  logic     csr_dir_purge_valid,
    input  set_idx_t csr_dir_purge_set,
    input  core_id_t csr_dir_purge_core,
    output logic     dir_csr_purge_ready,
    output logic     dir_csr_purge_done,

    // Retire table
    output retire_mask_t dir_csr_retire_valid,
    output dir_ecc_log_t dir_csr_retire      [NUM_RETIRE],
    output logic         dir_csr_retire_ovf,
    input  retire_mask_t csr_dir_retire_free
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Stage valids and operations
  logic                                valid_d0;
  logic                                valid_d1;
  logic                                valid_d2;
  logic                                valid_d3;
  logic                                valid_d4;
  dir_stage_op_t                       op_d0;
  dir_stage_op_t                       op_d1;
  dir_stage_op_t                       op_d2;
  dir_stage_op_t                       op_d3;
  set_idx_t                            set_d0;
  set_idx_t                            set_d1;
  set_idx_t                            set_d2;
  set_idx_t                            set_d3;
  set_idx_t                            set_d4;

  // Second pass of D2 on a corrected row, and its uncorrectable ways
  logic                                corrected_d2;
  logic            [     NUM_WAYS-1:0] bad_ways_d2;
  logic                                corrected_d3;
  logic            [     NUM_WAYS-1:0] bad_ways_d3;

  // Row registers of D2, D3 and D4
  dir_row_t                            read_row_d2;
  dir_data_row_t                       row_d3;
  dir_data_row_t                       write_row_d4;

  // Operation cancelled in D1 by a second pass in D2
  logic                                cancel_valid_q;
  dir_stage_op_t                       cancel_op_q;
  logic                                replay_d0;

  // D2 results
  dir_match_t                          match_d2;
  dir_match_t                          match_d3;
  logic                                error_found_d2;
  entry_t          [     NUM_WAYS-1:0] corrected_entries_d2;
  logic            [     NUM_WAYS-1:0] uncorrectable_ways_d2;

  // Way and entry masks, compared in D1 and used in D2
  logic            [     NUM_WAYS-1:0] locked_ways_d1;
  logic            [     NUM_WAYS-1:0] retired_ways_d1;
  logic            [     NUM_WAYS-1:0] locked_ways_d2;
  logic            [     NUM_WAYS-1:0] retired_ways_d2;
  logic            [      NUM_VIC-1:0] locked_entries_d1;
  logic            [      NUM_VIC-1:0] locked_entries_q;
  logic            [      NUM_VIC-1:0] locked_entries_d2;

  // Victim entry claimed in D3, before its lock shows
  logic                                claim_valid_q;
  vic_idx_t                            claim_index_q;

  // Input sampled ahead of D3, so that no port reaches the response
  // through the decision
  logic                                victim_enable_q;

  // Pins of the set in D2, and the masks that a purge uses in D3
  logic            [     NUM_WAYS-1:0] pinned_ways_d2;
  binv_idx_t                           pin_slots_d2          [     NUM_WAYS];
  logic            [     NUM_WAYS-1:0] locked_ways_d3;
  logic            [     NUM_WAYS-1:0] pinned_ways_d3;

  // Victim directory results
  logic                                vic_hit_d2;
  state_t                              vic_state_d2;
  vic_match_t                          vic_match_d3;
  vic_entry_t                          binv_entry_d3;
  vic_entry_t                          refill_entry_d3;
  vic_commit_t                         vic_commit_d3;
  vic_commit_t                         vic_commit;
  vic_purge_t                          vic_purge_d3;
  vic_purge_t                          vic_purge;
  logic                                binv_start_d3;
  dir_binv_start_t                     binv_start_data_d3;
  logic                                count_vic_hit_d3;
  logic                                count_binv_ovf_d3;
  logic                                count_binv_other_d3;

  // D3 results
  dir_data_row_t                       new_row_d3;
  dir_trk_rsp_t                        rsp_d3;
  logic                                row_write_d3;

  // Banks
  logic                                scrub_active;
  bank_row_t                           scrub_row_index;
  logic            [NUM_DIR_BANKS-1:0] bank_read;
  logic            [NUM_DIR_BANKS-1:0] bank_write;
  dir_row_t                            bank_read_data        [NUM_DIR_BANKS];
  dir_row_t                            ram_read_data;
  dir_row_t                            scrub_row;
  dir_row_t                            encoded_row_d4;

  // Control
  logic                                accept;
  logic                                trk_accept;
  logic                                purge_accept;
  logic                                port_open;
  logic                                same_set_busy;
  logic                                purge_set_busy;
  logic                                request_bank_busy;
  logic                                purge_bank_busy;
  logic                                purge_first;
  share_count_t                        share_count;
  logic                                purge_d0;
  logic                                purge_d3;
  logic                                slow_busy;
  logic                                report_busy;
  logic                                advance_d2;
  logic                                retry_d2;
  logic                                load_d2;
  logic                                cancel_d1;
  set_idx_t                            request_set;

  // ==========================================================================
  // Request acceptance
  // ==========================================================================

  assign request_set = line_set(trk_dir_req.line);
  assign set_d0 = line_set(op_d0.line);
  assign set_d1 = line_set(op_d1.line);
  assign set_d2 = line_set(op_d2.line);
  assign set_d3 = line_set(op_d3.line);

  // No forwarding, so a set is read again only after its row is written.
  // The operation in D4 writes at the end of this cycle, before any read
  // accepted now.
  assign same_set_busy = (valid_d0 && (set_d0 == request_set)) ||
      (valid_d1 && (set_d1 == request_set)) || (valid_d2 && (set_d2 == request_set)) ||
      (valid_d3 && (set_d3 == request_set));
  assign purge_set_busy = (valid_d0 && (set_d0 == csr_dir_purge_set)) ||
      (valid_d1 && (set_d1 == csr_dir_purge_set)) || (valid_d2 && (set_d2 == csr_dir_purge_set)) ||
      (valid_d3 && (set_d3 == csr_dir_purge_set));

  // The D3 operation writes its bank in the next cycle, when a read accepted
  // now is in D0. The rule is taken for every D3 operation, because whether
  // it writes is known too late for the ready.
  assign request_bank_busy = valid_d3 && (set_bank(set_d3) == set_bank(request_set));
  assign purge_bank_busy = valid_d3 && (set_bank(set_d3) == set_bank(csr_dir_purge_set));

  // A row on its second pass stops new operations until it has left D3, so
  // that at most three rows with uncorrectable entries lie behind it, which
  // the report queue holds. The cancelled operation goes first in the cycle
  // after the cancel.
  assign slow_busy = (valid_d2 && corrected_d2) || (valid_d3 && corrected_d3);

  assign port_open = dir_csr_scrub_done && !cancel_valid_q && !slow_busy && !report_busy;

  // A waiting purge takes the port when the trackers leave it, and in any
  // case after PURGE_SHARE - 1 tracker grants. Its turn holds the trackers
  // off even while its set or bank is busy, which lasts at most four cycles.
  assign purge_first = csr_dir_purge_valid && (share_count == share_count_t'(PURGE_SHARE - 1));

  // Only a valid request is compared with the sets in flight, because the
  // line of an idle tracker port may be unknown
  assign dir_trk_req_ready = port_open &&
      !(trk_dir_req_valid && (same_set_busy || request_bank_busy)) && !purge_first;
  assign trk_accept = trk_dir_req_valid && dir_trk_req_ready;
  assign dir_csr_purge_ready = port_open && !purge_set_busy && !purge_bank_busy && !trk_accept;
  assign purge_accept = csr_dir_purge_valid && dir_csr_purge_ready;
  assign accept = trk_accept || purge_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_count <= '0;
    end else if (purge_accept || !csr_dir_purge_valid) begin
      share_count <= '0;
    end else if (trk_accept) begin
      share_count <= share_count + 1'b1;
    end
  end

  // ==========================================================================
  // D0 and D1
  // ==========================================================================

  // A kill only ever cancels a tracker operation accepted in the previous
  // cycle, never a purge or a cancelled operation sent again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d0  <= 1'b0;
      valid_d1  <= 1'b0;
      purge_d0  <= 1'b0;
      replay_d0 <= 1'b0;
    end else begin
      valid_d0  <= accept || cancel_valid_q;
      valid_d1  <= valid_d0 && !(trk_dir_kill && !purge_d0 && !replay_d0);
      purge_d0  <= purge_accept || (cancel_valid_q && (cancel_op_q.op == DIR_OP_PURGE));
      replay_d0 <= cancel_valid_q;
    end
  end

  // A purge carries its set in the line, with a zero tag that nothing uses
  always_ff @(posedge clk) begin
    if (cancel_valid_q) begin
      op_d0 <= cancel_op_q;
    end else if (purge_accept) begin
      op_d0      <= '0;
      op_d0.op   <= DIR_OP_PURGE;
      op_d0.line <= LINE_W'(csr_dir_purge_set);
      op_d0.info <= op_info_t'(csr_dir_purge_core);
    end else if (trk_accept) begin
      op_d0.op         <= trk_dir_req.op;
      op_d0.trk        <= trk_dir_req.trk;
      op_d0.line       <= trk_dir_req.line;
      op_d0.info       <= request_info(trk_dir_req);
      op_d0.client_ack <= trk_dir_req.client_ack;
    end
    if (valid_d0) begin
      op_d1 <= op_d0;
    end
  end

  // A second pass keeps D2 for one more cycle, when the row of the operation
  // in D1 leaves its macro and has nowhere to go. That operation is cancelled
  // and sent again from D0 two cycles later. Every operation behind it was
  // accepted while it was in flight, so its set is free and the D3 stage of
  // the cancel cycle is empty, and it needs no new check.
  assign cancel_d1 = valid_d1 && retry_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
    end else begin
      cancel_valid_q <= cancel_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_d1) begin
      cancel_op_q <= op_d1;
    end
  end

  // ==========================================================================
  // D1: locks and retired ways
  // ==========================================================================

  // The lock compare runs a cycle early to keep it out of the PLRU paths of
  // D2. Way locks of a set are only added after a response for that set,
  // which the same-set stall keeps apart from this lookup, so the early
  // sample can only hold a released lock for one more cycle. Entry locks are
  // not tied to the set, and the claim register below covers the one added
  // by the operation in D3.
  //
  // A lookup or a re-install leaves out the lock of its own client, a
  // tracker or a CompAck entry. Clears and purges have no lock of their own.
  localparam int LockW = $clog2(NUM_LOCK);

  logic             has_client_d1;
  logic [LockW-1:0] own_index_d1;

  assign has_client_d1 = (op_d1.op == DIR_OP_LOOKUP) || (op_d1.op == DIR_OP_REINSTALL);
  assign own_index_d1 = op_d1.client_ack ? LockW'(NUM_TRK + int'(op_d1.trk[ACK_W-1:0])) :
      LockW'(op_d1.trk);

  always_comb begin
    logic own_lock;
    locked_ways_d1    = '0;
    locked_entries_d1 = '0;
    for (int index = 0; index < NUM_LOCK; index++) begin
      own_lock = has_client_d1 && (LockW'(index) == own_index_d1);
      if (trk_dir_lock[index].loc.valid && !own_lock) begin
        if (trk_dir_lock[index].loc.in_vic) begin
          locked_entries_d1[trk_dir_lock[index].loc.index[VIC_W-1:0]] = 1'b1;
        end else if (trk_dir_lock[index].set == set_d1) begin
          locked_ways_d1[trk_dir_lock[index].loc.index[WAY_W-1:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_d2) begin
      locked_ways_d2  <= locked_ways_d1;
      retired_ways_d2 <= retired_ways_d1;
    end
  end

  // The claim is folded in on the first D2 cycle, so a second pass keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_entries_q <= '0;
    end else if (load_d2) begin
      locked_entries_q <= locked_entries_d1;
    end else if (retry_d2) begin
      locked_entries_q <= locked_entries_d2;
    end
  end

  always_comb begin
    locked_entries_d2 = locked_entries_q;
    if (claim_valid_q) begin
      locked_entries_d2[claim_index_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= 1'b0;
      claim_index_q <= '0;
    end else begin
      claim_valid_q <= dir_trk_rsp_valid && dir_trk_rsp.loc.valid && dir_trk_rsp.loc.in_vic &&
          ((dir_trk_rsp.result == DIR_RES_DONE) ||
           ((dir_trk_rsp.result == DIR_RES_CLEARED) && dir_trk_rsp.owner_valid));
      claim_index_q <= dir_trk_rsp.loc.index[VIC_W-1:0];
    end
  end

  // ==========================================================================
  // Row array
  // ==========================================================================

  // The D4 write goes in its first cycle. The bank rule at the port keeps
  // it away from the read in D0, and the scrub writes every bank at once.
  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_bank
    logic      access_enable;
    logic      access_write;
    bank_row_t access_address;
    dir_row_t  access_data;

    assign bank_read[bank] = valid_d0 && (set_bank(set_d0) == DIR_BANK_W'(bank));
    assign bank_write[bank] = valid_d4 && (set_bank(set_d4) == DIR_BANK_W'(bank));

    assign access_enable = scrub_active || bank_read[bank] || bank_write[bank];
    assign access_write = scrub_active || bank_write[bank];

    always_comb begin
      if (scrub_active) begin
        access_address = scrub_row_index;
        access_data    = scrub_row;
      end else if (bank_write[bank]) begin
        access_address = set_row(set_d4);
        access_data    = encoded_row_d4;
      end else begin
        access_address = set_row(set_d0);
        access_data    = encoded_row_d4;
      end
    end

    mhn_sp_ram #(
        .DEPTH          (DIR_BANK_ROWS),
        .WIDTH          (ROW_W),
        .REGISTER_INPUTS(1'b0)
    ) u_ram (
        .clk           (clk),
        .rst_n         (rst_n),
        .access_enable (access_enable),
        .access_write  (access_write),
        .access_address(access_address),
        .access_data   (access_data),
        .read_data     (bank_read_data[bank])
    );
  end

  // Read row of the D1 operation
  assign ram_read_data = bank_read_data[set_bank(set_d1)];

  // ==========================================================================
  // Reset scrub
  // ==========================================================================

  logic [ECC_W-1:0] invalid_check;

  mhn_secded_enc #(
      .DATA_WIDTH (ENTRY_DATA_W),
      .CHECK_WIDTH(ECC_W)
  ) u_invalid_enc (
      .data ('0),
      .check(invalid_check)
  );

  always_comb begin
    scrub_row = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      scrub_row.ways[way].check = invalid_check;
    end
  end

  assign scrub_active = !dir_csr_scrub_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_row_index    <= '0;
      dir_csr_scrub_done <= 1'b0;
    end else if (scrub_active) begin
      scrub_row_index <= scrub_row_index + 1'b1;
      if (scrub_row_index == BANK_ROW_W'(DIR_BANK_ROWS - 1)) begin
        dir_csr_scrub_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // D2: checks, match and way choice
  // ==========================================================================

  // A row with any check failure is corrected in place and looked at again
  // in the next cycle, which cancels the operation in D1
  assign retry_d2   = valid_d2 && error_found_d2;
  assign advance_d2 = valid_d2 && !error_found_d2;
  assign load_d2    = valid_d1 && !retry_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2     <= 1'b0;
      corrected_d2 <= 1'b0;
    end else begin
      valid_d2     <= retry_d2 || load_d2;
      corrected_d2 <= retry_d2;
    end
  end

  // The first pass always stores the corrected entries, which equal the read
  // ones when no check fails, so that the load enable waits for no syndrome.
  // Uncorrectable entries are masked in the second pass and cleared on the
  // way to the D3 row.
  always_ff @(posedge clk) begin
    if (retry_d2) begin
      bad_ways_d2 <= uncorrectable_ways_d2;
      for (int way = 0; way < NUM_WAYS; way++) begin
        read_row_d2.ways[way].entry <= corrected_entries_d2[way];
      end
    end else if (valid_d1) begin
      op_d2       <= op_d1;
      read_row_d2 <= ram_read_data;
    end
  end

  // Ways of the set pinned by a back-invalidation in place
  always_comb begin
    pinned_ways_d2 = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      pin_slots_d2[way] = '0;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (binv_dir_pin[slot].valid && !binv_dir_pin[slot].loc.in_vic &&
          (binv_dir_pin[slot].set == set_d2)) begin
        pinned_ways_d2[binv_dir_pin[slot].loc.index[WAY_W-1:0]] = 1'b1;
        pin_slots_d2[binv_dir_pin[slot].loc.index[WAY_W-1:0]]   = BINV_W'(slot);
      end
    end
  end

  mhn_vic u_vic (
      .clk              (clk),
      .rst_n            (rst_n),
      .behind_valid_d0  (valid_d0 && !(trk_dir_kill && !purge_d0 && !replay_d0) && !purge_d0),
      .line_d0          (op_d0.line),
      .valid_d1         (valid_d1),
      .lookup_d1        (op_d1.op != DIR_OP_PURGE),
      .line_d1          (op_d1.line),
      .load_d2          (load_d2),
      .retry_d2         (retry_d2),
      .advance_d2       (advance_d2),
      .set_d2           (set_d2),
      .locked_entries_d2(locked_entries_d2),
      .binv_dir_pin     (binv_dir_pin),
      .hit_d2           (vic_hit_d2),
      .hit_state_d2     (vic_state_d2),
      .match_d3         (vic_match_d3),
      .binv_entry_d3    (binv_entry_d3),
      .refill_entry_d3  (refill_entry_d3),
      .commit           (vic_commit),
      .purge            (vic_purge)
  );

  lookup_info_t lookup_info_d2;

  assign lookup_info_d2 = info_lookup(op_d2.info);

  mhn_dir_lookup u_lookup (
      .row               (read_row_d2),
      .line              (op_d2.line),
      .opcode            (lookup_info_d2.opcode),
      .src_id            (lookup_info_d2.src_id),
      .corrected         (corrected_d2),
      .bad_ways          (corrected_d2 ? bad_ways_d2 : '0),
      .locked_ways       (locked_ways_d2),
      .retired_ways      (retired_ways_d2),
      .pinned_ways       (pinned_ways_d2),
      .pin_slots         (pin_slots_d2),
      .vic_hit           (vic_hit_d2),
      .vic_state         (vic_state_d2),
      .match             (match_d2),
      .error_found       (error_found_d2),
      .corrected_entries (corrected_entries_d2),
      .uncorrectable_ways(uncorrectable_ways_d2)
  );

  // ==========================================================================
  // D3: decision and response
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3     <= 1'b0;
      corrected_d3 <= 1'b0;
    end else begin
      valid_d3     <= advance_d2;
      corrected_d3 <= advance_d2 && corrected_d2;
    end
  end

  // A re-install allocates on a miss exactly when its state is valid
  always_ff @(posedge clk) begin
    if (advance_d2) begin
      op_d3          <= op_d2;
      match_d3       <= match_d2;
      bad_ways_d3    <= corrected_d2 ? bad_ways_d2 : '0;
      locked_ways_d3 <= locked_ways_d2;
      pinned_ways_d3 <= pinned_ways_d2;
      if (op_d2.op == DIR_OP_REINSTALL) begin
        match_d3.miss_allocates <= (info_state(op_d2.info).fmt != FMT_INV);
      end
    end
  end

  // Uncorrectable entries leave as INV
  always_ff @(posedge clk) begin
    if (advance_d2) begin
      row_d3.plru <= read_row_d2.plru;
      for (int way = 0; way < NUM_WAYS; way++) begin
        row_d3.entries[way] <= (corrected_d2 && bad_ways_d2[way]) ? '0 :
            read_row_d2.ways[way].entry;
      end
    end
  end

  assign purge_d3 = valid_d3 && (op_d3.op == DIR_OP_PURGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_enable_q <= 1'b1;
    end else begin
      victim_enable_q <= csr_dir_victim_enable;
    end
  end

  // The busy bits come from registers of the slots and are read in D3
  // itself, where a slot started by the operation ahead already shows busy

  mhn_dir_update u_update (
      .op              (op_d3),
      .match           (match_d3),
      .vic             (vic_match_d3),
      .row             (row_d3),
      .corrected       (corrected_d3),
      .victim_enable   (victim_enable_q),
      .binv_busy       (binv_dir_busy),
      .binv_entry      (binv_entry_d3),
      .refill_entry    (refill_entry_d3),
      .locked_ways     (locked_ways_d3),
      .pinned_ways     (pinned_ways_d3),
      .rsp             (rsp_d3),
      .row_write       (row_write_d3),
      .new_row         (new_row_d3),
      .vic_commit      (vic_commit_d3),
      .vic_purge       (vic_purge_d3),
      .binv_start_valid(binv_start_d3),
      .binv_start      (binv_start_data_d3),
      .count_vic_hit   (count_vic_hit_d3),
      .count_binv_ovf  (count_binv_ovf_d3),
      .count_binv_other(count_binv_other_d3)
  );

  // A purge has no client, and reports its end to the registers instead
  assign dir_trk_rsp_valid  = valid_d3 && !purge_d3;
  assign dir_trk_rsp        = rsp_d3;
  assign dir_csr_purge_done = purge_d3;

  // Victim changes take effect at the end of D3
  always_comb begin
    vic_commit       = vic_commit_d3;
    vic_commit.write = valid_d3 && vic_commit_d3.write;
    vic_commit.touch = valid_d3 && vic_commit_d3.touch;
  end

  always_comb begin
    vic_purge       = vic_purge_d3;
    vic_purge.valid = purge_d3;
  end

  assign dir_binv_start_valid = valid_d3 && binv_start_d3;
  assign dir_binv_start       = binv_start_data_d3;
  assign dir_csr_vic_hit      = valid_d3 && count_vic_hit_d3;
  assign dir_csr_binv_ovf     = valid_d3 && count_binv_ovf_d3;
  assign dir_csr_binv_other   = valid_d3 && count_binv_other_d3;

  // ==========================================================================
  // D4: encode and write
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4 <= 1'b0;
    end else begin
      valid_d4 <= valid_d3 && row_write_d3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d3 && row_write_d3) begin
      write_row_d4 <= new_row_d3;
      set_d4       <= set_d3;
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_encode
    mhn_secded_enc #(
        .DATA_WIDTH (ENTRY_DATA_W),
        .CHECK_WIDTH(ECC_W)
    ) u_enc (
        .data (write_row_d4.entries[way]),
        .check(encoded_row_d4.ways[way].check)
    );

    assign encoded_row_d4.ways[way].entry = write_row_d4.entries[way];
  end

  assign encoded_row_d4.plru = write_row_d4.plru;

  // ==========================================================================
  // Uncorrectable entries
  // ==========================================================================

  mhn_dir_retire u_retire (
      .clk                 (clk),
      .rst_n               (rst_n),
      .report_valid        (valid_d3 && (bad_ways_d3 != '0)),
      .report_set          (set_d3),
      .report_ways         (bad_ways_d3),
      .lookup_set          (set_d1),
      .retired_ways        (retired_ways_d1),
      .busy                (report_busy),
      .lost_valid          (dir_trk_lost_valid),
      .lost                (dir_trk_lost),
      .dir_csr_ecc_valid   (dir_csr_ecc_valid),
      .dir_csr_ecc         (dir_csr_ecc),
      .dir_csr_retire_valid(dir_csr_retire_valid),
      .dir_csr_retire      (dir_csr_retire),
      .dir_csr_retire_ovf  (dir_csr_retire_ovf),
      .csr_dir_retire_free (csr_dir_retire_free)
  );

endmodule
