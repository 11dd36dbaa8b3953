// ============================================================================
// mhn_dir_miter.sv : Directory against a mutated copy, by induction
// ============================================================================

// The mutated copy is built by scripts/mutant_sby.py, which renames its
// modules mhn_gate_* so that both copies load into one design

module mhn_dir_miter
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input logic                        req_valid,
    input trk_dir_req_t                req,
    input logic                        kill,
    input trk_lock_t                   lock         [NUM_LOCK],
    input logic         [NUM_BINV-1:0] free_busy,
    input binv_pin_t                   free_pin     [NUM_BINV],
    input logic                        victim_enable,
    input logic                        purge_valid,
    input set_idx_t                    purge_set,
    input core_id_t                    purge_core,
    input retire_mask_t                retire_free,
    input logic                        slot_clear,
    input binv_idx_t                   clear_slot,
    input trk_dir_req_t                clear_free
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // ==========================================================================
  // Shared inputs
  // ==========================================================================

  logic                           trk_dir_req_valid;
  trk_dir_req_t                   trk_dir_req;
  logic            [NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                      binv_dir_pin      [NUM_BINV];

  logic                           gold_req_ready;
  logic                           gold_rsp_valid;
  dir_trk_rsp_t                   gold_rsp;
  logic                           gold_start_valid;
  dir_binv_start_t                gold_start;
  logic                           gate_req_ready;
  logic                           gate_rsp_valid;
  dir_trk_rsp_t                   gate_rsp;
  logic                           gate_start_valid;
  dir_binv_start_t                gate_start;

`ifdef MHN_MITER_SLOTS
  // Back-invalidation slots as the port tables give them: busy and pinned
  // from the cycle after the start to the cycle after the CLEARED response
  // that names the slot. A slot sends one clear, with the location, line and
  // owner of its start. Every other request is free.
  typedef enum logic [1:0] {
    SLOT_FREE     = 2'h0,
    SLOT_SNOOP    = 2'h1,
    SLOT_CLEARING = 2'h2
  } slot_phase_e;

  slot_phase_e     slot_phase   [NUM_BINV];
  dir_binv_start_t slot_start   [NUM_BINV];
  logic            clear_accept;

  always_comb begin
    trk_dir_req_valid = rst_n && (req_valid || slot_clear);
    trk_dir_req       = req;
    if (slot_clear) begin
      trk_dir_req             = '0;
      trk_dir_req.op          = DIR_OP_CLEAR;
      trk_dir_req.slot        = clear_slot;
      trk_dir_req.loc         = slot_start[clear_slot].loc;
      trk_dir_req.line        = slot_start[clear_slot].line;
      trk_dir_req.trk         = slot_start[clear_slot].owner;
      trk_dir_req.owner_valid = slot_start[clear_slot].owner_valid;
      trk_dir_req.client_ack  = slot_start[clear_slot].owner_ack;
    end
  end

  always_comb begin
    assume ((32'(clear_slot) < NUM_BINV) || !slot_clear);
    if (slot_clear) begin
      assume (slot_phase[clear_slot] == SLOT_SNOOP);
    end
    if (req_valid && !slot_clear) begin
      assume ((req.op == DIR_OP_LOOKUP) || (req.op == DIR_OP_REINSTALL));
    end
  end

  assign clear_accept = trk_dir_req_valid && slot_clear && gold_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        slot_phase[slot] <= SLOT_FREE;
        slot_start[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (gold_rsp_valid && (gold_rsp.result == DIR_RES_CLEARED) &&
            (32'(gold_rsp.slot) == slot)) begin
          slot_phase[slot] <= SLOT_FREE;
        end
      end
      if (clear_accept) begin
        slot_phase[clear_slot] <= SLOT_CLEARING;
      end
      if (gold_start_valid) begin
        slot_phase[gold_start.slot] <= SLOT_SNOOP;
        slot_start[gold_start.slot] <= gold_start;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      binv_dir_busy[slot]      = (slot_phase[slot] != SLOT_FREE);
      binv_dir_pin[slot].valid = (slot_phase[slot] != SLOT_FREE);
      binv_dir_pin[slot].loc   = slot_start[slot].loc;
      binv_dir_pin[slot].set   = line_set(slot_start[slot].line);
    end
  end
`else
  logic unused_slot_inputs;

  assign unused_slot_inputs = slot_clear ^ (^clear_slot);
  assign trk_dir_req_valid  = rst_n && req_valid;
  assign trk_dir_req        = req;
  assign binv_dir_busy      = free_busy;
  assign binv_dir_pin       = free_pin;
`endif

  // ==========================================================================
  // Request of the second copy
  // ==========================================================================

  trk_dir_req_t gate_dir_req;

`ifdef MHN_MITER_CLEAR_FREE
  // A clear of the second copy keeps the fields that the back-invalidation
  // slots assign and takes free values in every other field
  always_comb begin
    gate_dir_req = trk_dir_req;
    if (trk_dir_req.op == DIR_OP_CLEAR) begin
      gate_dir_req             = clear_free;
      gate_dir_req.op          = trk_dir_req.op;
      gate_dir_req.trk         = trk_dir_req.trk;
      gate_dir_req.opcode      = trk_dir_req.opcode;
      gate_dir_req.line        = trk_dir_req.line;
      gate_dir_req.slot        = trk_dir_req.slot;
      gate_dir_req.loc         = trk_dir_req.loc;
      gate_dir_req.owner_valid = trk_dir_req.owner_valid;
      gate_dir_req.client_ack  = trk_dir_req.client_ack;
    end
  end
`else
  logic unused_clear_free;

  assign unused_clear_free = ^clear_free;
  assign gate_dir_req      = trk_dir_req;
`endif

  // ==========================================================================
  // The two copies
  // ==========================================================================

  `define MHN_MITER_DIR(MODULE, NAME, REQUEST)                                 \
  logic            NAME``_scrub_done;                                         \
  logic            NAME``_ecc_valid;                                          \
  dir_ecc_log_t    NAME``_ecc;                                                \
  logic            NAME``_vic_hit;                                            \
  logic            NAME``_binv_ovf;                                           \
  logic            NAME``_binv_other;                                         \
  logic            NAME``_lost_valid;                                         \
  dir_ecc_log_t    NAME``_lost;                                               \
  logic            NAME``_purge_ready;                                        \
  logic            NAME``_purge_done;                                         \
  retire_mask_t    NAME``_retire_valid;                                       \
  dir_ecc_log_t    NAME``_retire [NUM_RETIRE];                                \
  logic            NAME``_retire_ovf;                                         \
  MODULE u_``NAME (                                                           \
      .clk                  (clk),                                            \
      .rst_n                (rst_n),                                          \
      .trk_dir_req_valid    (trk_dir_req_valid),                              \
      .trk_dir_req          (REQUEST),                                        \
      .dir_trk_req_ready    (NAME``_req_ready),                               \
      .trk_dir_kill         (kill),                                           \
      .dir_trk_rsp_valid    (NAME``_rsp_valid),                               \
      .dir_trk_rsp          (NAME``_rsp),                                     \
      .trk_dir_lock         (lock),                                           \
      .dir_binv_start_valid (NAME``_start_valid),                             \
      .dir_binv_start       (NAME``_start),                                   \
      .binv_dir_busy        (binv_dir_busy),                                  \
      .binv_dir_pin         (binv_dir_pin),                                   \
      .csr_dir_victim_enable(victim_enable),                                  \
      .dir_csr_scrub_done   (NAME``_scrub_done),                              \
      .dir_csr_ecc_valid    (NAME``_ecc_valid),                               \
      .dir_csr_ecc          (NAME``_ecc),                                     \
      .dir_csr_vic_hit      (NAME``_vic_hit),                                 \
      .dir_csr_binv_ovf     (NAME``_binv_ovf),                                \
      .dir_csr_binv_other   (NAME``_binv_other),                              \
      .dir_trk_lost_valid   (NAME``_lost_valid),                              \
      .dir_trk_lost         (NAME``_lost),                                    \
      .csr_dir_purge_valid  (purge_valid),                                    \
      .csr_dir_purge_set    (purge_set),                                      \
      .csr_dir_purge_core   (purge_core),                                     \
      .dir_csr_purge_ready  (NAME``_purge_ready),                             \
      .dir_csr_purge_done   (NAME``_purge_done),                              \
      .dir_csr_retire_valid (NAME``_retire_valid),                            \
      .dir_csr_retire       (NAME``_retire),                                  \
      .dir_csr_retire_ovf   (NAME``_retire_ovf),                              \
      .csr_dir_retire_free  (retire_free)                                     \
  );

  `MHN_MITER_DIR(mhn_dir, gold, trk_dir_req)
  `MHN_MITER_DIR(mhn_gate_dir, gate, gate_dir_req)

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // A payload is compared while its valid is high. The slot of an answer is
  // compared only on PARK, WAIT and CLEARED, the answers that define it.
  dir_trk_rsp_t gold_rsp_seen;
  dir_trk_rsp_t gate_rsp_seen;

  always_comb begin
    gold_rsp_seen = gold_rsp;
    gate_rsp_seen = gate_rsp;
`ifdef MHN_MITER_SLOT_DEFINED
    if ((gold_rsp.result == DIR_RES_DONE) || (gold_rsp.result == DIR_RES_REPLAY)) begin
      gold_rsp_seen.slot = '0;
      gate_rsp_seen.slot = '0;
    end
`endif
  end

  always_comb begin
    if (rst_n) begin
      a_req_ready : assert (gold_req_ready == gate_req_ready);
      a_rsp_valid : assert (gold_rsp_valid == gate_rsp_valid);
      a_start_valid : assert (gold_start_valid == gate_start_valid);
      a_scrub_done : assert (gold_scrub_done == gate_scrub_done);
      a_ecc_valid : assert (gold_ecc_valid == gate_ecc_valid);
      a_vic_hit : assert (gold_vic_hit == gate_vic_hit);
      a_binv_ovf : assert (gold_binv_ovf == gate_binv_ovf);
      a_binv_other : assert (gold_binv_other == gate_binv_other);
      a_lost_valid : assert (gold_lost_valid == gate_lost_valid);
      a_purge_ready : assert (gold_purge_ready == gate_purge_ready);
      a_purge_done : assert (gold_purge_done == gate_purge_done);
      a_retire_valid : assert (gold_retire_valid == gate_retire_valid);
      a_retire_ovf : assert (gold_retire_ovf == gate_retire_ovf);
      if (gold_rsp_valid) begin
        a_rsp : assert (gold_rsp_seen == gate_rsp_seen);
      end
      if (gold_start_valid) begin
        a_start : assert (gold_start == gate_start);
      end
      if (gold_ecc_valid) begin
        a_ecc : assert (gold_ecc == gate_ecc);
      end
      if (gold_lost_valid) begin
        a_lost : assert (gold_lost == gate_lost);
      end
      for (int index = 0; index < NUM_RETIRE; index++) begin
        if (gold_retire_valid[index]) begin
          assert (gold_retire[index] == gate_retire[index]);
        end
      end
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  // Control registers are equal in every cycle. A stage payload is equal
  // while its stage holds an operation, which is when the logic reads it.
  `define MHN_MITER_SAME(PATH) \
  a_same_``PATH : assert (u_gold.PATH == u_gate.PATH);
  `define MHN_MITER_WHEN(VALID, PATH) \
  if (u_gold.VALID) begin a_when_``PATH : assert (u_gold.PATH == u_gate.PATH); end

  always_comb begin
    if (rst_n) begin
      `MHN_MITER_SAME(valid_d0)
      `MHN_MITER_SAME(valid_d1)
      `MHN_MITER_SAME(valid_d2)
      `MHN_MITER_SAME(valid_d3)
      `MHN_MITER_SAME(valid_d4)
      `MHN_MITER_SAME(purge_d0)
      `MHN_MITER_SAME(replay_d0)
      `MHN_MITER_SAME(cancel_valid_q)
      `MHN_MITER_SAME(share_count)
      `MHN_MITER_SAME(claim_valid_q)
      `MHN_MITER_SAME(locked_entries_q)
      `MHN_MITER_SAME(scrub_row_index)
      `MHN_MITER_SAME(corrected_d2)
      `MHN_MITER_SAME(corrected_d3)
      `MHN_MITER_SAME(victim_enable_q)
      `MHN_MITER_WHEN(valid_d0, op_d0)
      `MHN_MITER_WHEN(valid_d1, op_d1)
      `MHN_MITER_WHEN(valid_d1, ram_read_data)
      `MHN_MITER_WHEN(cancel_valid_q, cancel_op_q)
      `MHN_MITER_WHEN(valid_d2, op_d2)
      `MHN_MITER_WHEN(valid_d2, read_row_d2)
      `MHN_MITER_WHEN(valid_d2, locked_ways_d2)
      `MHN_MITER_WHEN(valid_d2, retired_ways_d2)
      `MHN_MITER_WHEN(valid_d3, op_d3)
      `MHN_MITER_WHEN(valid_d3, match_d3)
      `MHN_MITER_WHEN(valid_d3, bad_ways_d3)
      `MHN_MITER_WHEN(valid_d3, locked_ways_d3)
      `MHN_MITER_WHEN(valid_d3, pinned_ways_d3)
      `MHN_MITER_WHEN(valid_d3, row_d3)
      `MHN_MITER_WHEN(valid_d4, write_row_d4)
      `MHN_MITER_WHEN(valid_d4, set_d4)
      `MHN_MITER_WHEN(claim_valid_q, claim_index_q)
      if (u_gold.valid_d2 && u_gold.corrected_d2) begin
        a_when_bad_ways_d2 : assert (u_gold.bad_ways_d2 == u_gate.bad_ways_d2);
      end
    end
  end

  // Pipeline lemmas of the original copy: operations enter after the reset
  // scrub, and a read in D0 never meets the D4 write of its bank
  always_comb begin
    if (rst_n) begin
      a_scrubbed :
      assert (u_gold.dir_csr_scrub_done || !(u_gold.valid_d0 || u_gold.valid_d1 || u_gold.valid_d2 ||
                                            u_gold.valid_d3 || u_gold.valid_d4 ||
                                            u_gold.cancel_valid_q));
      a_cancel_alone : assert (!(u_gold.cancel_valid_q && u_gold.valid_d3));
      a_dropped_written : assert (!u_gold.u_vic.dropped_valid_q || u_gold.u_vic.written_valid_q);
      a_bank_apart :
      assert (!(u_gold.valid_d0 && u_gold.valid_d4 && (set_bank(
          u_gold.set_d0
      ) == set_bank(
          u_gold.set_d4
      ))));
    end
  end

  // Row array, equal once the reset scrub has written the row
  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_bank
    for (genvar row = 0; row < DIR_BANK_ROWS; row++) begin : gen_row
      always_comb begin
        if (rst_n && (u_gold.dir_csr_scrub_done || (row < 32'(u_gold.scrub_row_index)))) begin
          assert (u_gold.gen_bank[bank].u_ram.gen_flops.storage[row] ==
                  u_gate.gen_bank[bank].u_ram.gen_flops.storage[row]);
        end
      end
    end
  end

  // Victim directory
  always_comb begin
    if (rst_n) begin
      for (int index = 0; index < NUM_VIC; index++) begin
        assert (u_gold.u_vic.entry_q[index] == u_gate.u_vic.entry_q[index]);
      end
      a_vic_plru : assert (u_gold.u_vic.plru_q == u_gate.u_vic.plru_q);
      a_vic_dropped : assert (u_gold.u_vic.dropped_valid_q == u_gate.u_vic.dropped_valid_q);
      a_vic_written : assert (u_gold.u_vic.written_valid_q == u_gate.u_vic.written_valid_q);
      if (u_gold.u_vic.written_valid_q) begin
        a_vic_dropped_index : assert (u_gold.u_vic.dropped_index_q == u_gate.u_vic.dropped_index_q);
      end
      if (u_gold.valid_d2) begin
        a_vic_match_valid : assert (u_gold.u_vic.match_valid_q == u_gate.u_vic.match_valid_q);
        a_vic_match_index : assert (u_gold.u_vic.match_index_q == u_gate.u_vic.match_index_q);
      end
    end
  end

  // The slot that drains a hit entry is read only for a WAIT on that entry
  vic_match_t gold_choice;
  vic_match_t gate_choice;

  always_comb begin
    gold_choice = u_gold.u_vic.choice_d3;
    gate_choice = u_gate.u_vic.choice_d3;
    if (!(gold_choice.hit && gold_choice.draining)) begin
      gold_choice.drain_slot = '0;
      gate_choice.drain_slot = '0;
    end
  end

  always_comb begin
    if (rst_n && u_gold.valid_d3) begin
      a_vic_choice : assert (gold_choice == gate_choice);
      a_vic_second_free :
      assert ({u_gold.u_vic.second_free_valid_d3, u_gold.u_vic.second_free_index_d3} ==
              {u_gate.u_vic.second_free_valid_d3, u_gate.u_vic.second_free_index_d3});
      a_vic_second_refill :
      assert ({u_gold.u_vic.second_refill_valid_d3, u_gold.u_vic.second_refill_index_d3} ==
              {u_gate.u_vic.second_refill_valid_d3, u_gate.u_vic.second_refill_index_d3});
    end
  end

  // Uncorrectable-entry queue and retire table
  always_comb begin
    if (rst_n) begin
      a_retire_slots : assert (u_gold.u_retire.slot_valid == u_gate.u_retire.slot_valid);
      a_retire_active : assert (u_gold.u_retire.active_valid == u_gate.u_retire.active_valid);
      a_retire_entries : assert (u_gold.u_retire.entry_valid == u_gate.u_retire.entry_valid);
      if (u_gold.u_retire.active_valid) begin
        a_retire_active_set : assert (u_gold.u_retire.active_set == u_gate.u_retire.active_set);
        a_retire_active_ways : assert (u_gold.u_retire.active_ways == u_gate.u_retire.active_ways);
      end
      for (int slot = 0; slot < u_gold.u_retire.QueueDepth; slot++) begin
        if (u_gold.u_retire.slot_valid[slot]) begin
          assert (u_gold.u_retire.slot_set[slot] == u_gate.u_retire.slot_set[slot]);
          assert (u_gold.u_retire.slot_ways[slot] == u_gate.u_retire.slot_ways[slot]);
        end
      end
      for (int index = 0; index < NUM_RETIRE; index++) begin
        if (u_gold.u_retire.entry_valid[index]) begin
          assert (u_gold.u_retire.entry_set[index] == u_gate.u_retire.entry_set[index]);
          assert (u_gold.u_retire.entry_way[index] == u_gate.u_retire.entry_way[index]);
        end
      end
    end
  end

`ifdef MHN_MITER_SLOTS
  // ==========================================================================
  // Pin invariant
  // ==========================================================================

  // Every draining victim entry is named by the pin of a busy slot
  logic [NUM_VIC-1:0] pinned_entries;

  always_comb begin
    pinned_entries = '0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if ((slot_phase[slot] != SLOT_FREE) && slot_start[slot].loc.in_vic) begin
        pinned_entries[slot_start[slot].loc.index[VIC_W-1:0]] = 1'b1;
      end
    end
  end

  // Clears in flight, each the only one of its slot, with the location of
  // its start
  logic          stage_valid[       5];
  dir_stage_op_t stage_op   [       5];
  int            clears     [NUM_BINV];

  assign stage_valid = '{
          u_gold.valid_d0,
          u_gold.valid_d1,
          u_gold.valid_d2,
          u_gold.valid_d3,
          u_gold.cancel_valid_q
      };
  assign stage_op = '{u_gold.op_d0, u_gold.op_d1, u_gold.op_d2, u_gold.op_d3, u_gold.cancel_op_q};

  always_comb begin
    clear_info_t clear;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      clears[slot] = 0;
    end
    for (int stage = 0; stage < 5; stage++) begin
      clear = info_clear(stage_op[stage].info);
      if (stage_valid[stage] && (stage_op[stage].op == DIR_OP_CLEAR)) begin
        clears[clear.slot] = clears[clear.slot] + 1;
        if (rst_n) begin
          assert (slot_phase[clear.slot] == SLOT_CLEARING);
          assert (clear.loc == slot_start[clear.slot].loc);
        end
      end
    end
    if (rst_n) begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        assert (clears[slot] <= 1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int index = 0; index < NUM_VIC; index++) begin
        if (u_gold.u_vic.entry_q[index].vstate == VIC_DRAINING) begin
          assert (pinned_entries[index]);
        end
      end
    end
  end
`endif

endmodule
