// ============================================================================
// mhn_dir_inv.sv : Proof harness of the directory invariants
// ============================================================================

module mhn_dir_inv
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int HARNESS_TRK    = 2,
    parameter int NUM_AGENTS     = HARNESS_TRK + NUM_BINV,
    parameter int AGENT_CHOICE_W = $clog2(HARNESS_TRK + NUM_BINV),
    parameter int LINE_KEY_W     = SET_W + 2
) (
    input logic clk,

    // Free inputs, new in every cycle
    input logic                          present,
    input logic     [AGENT_CHOICE_W-1:0] choice,
    input req_op_e                       new_opcode,
    input node_id_t                      new_src,
    input logic     [    LINE_KEY_W-1:0] new_key,
    input logic     [   HARNESS_TRK-1:0] complete,
    input logic     [   HARNESS_TRK-1:0] stash_answer,
    input logic     [   HARNESS_TRK-1:0] stash_accept,
    input logic                          victim_enable,
    input logic                          purge_offer,
    input set_idx_t                      purge_offer_set,
    input core_id_t                      purge_offer_core
);

  // ==========================================================================
  // Reset and ghost choice
  // ==========================================================================

  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Ghost line and ghost core. Neither register has a reset or an initial
  // value, so each is a free constant of the trace. Lines differ in the set
  // and the two low tag bits only, because the directory compares tags for
  // equality alone and the upper bits add nothing but solver load.
  logic     [LINE_KEY_W-1:0] ghost_key;
  core_id_t                  ghost_core;
  line_t                     ghost_line;
  line_t                     new_line;
  logic                      ghost_holds;

  always_ff @(posedge clk) begin
    ghost_key  <= ghost_key;
    ghost_core <= ghost_core;
  end

  assign ghost_line = line_t'(ghost_key);
  assign new_line   = line_t'(new_key);


  // ==========================================================================
  // Directory under proof
  // ==========================================================================

  logic                           trk_dir_req_valid;
  trk_dir_req_t                   trk_dir_req;
  logic                           dir_trk_req_ready;
  logic                           trk_dir_kill;
  logic                           dir_trk_rsp_valid;
  dir_trk_rsp_t                   dir_trk_rsp;
  trk_lock_t                      trk_dir_lock         [  NUM_LOCK];
  logic                           dir_binv_start_valid;
  dir_binv_start_t                dir_binv_start;
  logic            [NUM_BINV-1:0] binv_dir_busy;
  binv_pin_t                      binv_dir_pin         [  NUM_BINV];
  logic                           csr_dir_purge_valid;
  set_idx_t                       csr_dir_purge_set;
  core_id_t                       csr_dir_purge_core;
  logic                           dir_csr_purge_ready;
  logic                           dir_csr_purge_done;
  logic                           dir_csr_scrub_done;

  logic                           unused_ecc_valid;
  dir_ecc_log_t                   unused_ecc;
  logic                           unused_vic_hit;
  logic                           unused_binv_ovf;
  logic                           unused_binv_other;
  logic                           unused_lost_valid;
  dir_ecc_log_t                   unused_lost;
  retire_mask_t                   unused_retire_valid;
  dir_ecc_log_t                   unused_retire        [NUM_RETIRE];
  logic                           unused_retire_ovf;

  mhn_dir u_dir (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_dir_req_valid    (trk_dir_req_valid),
      .trk_dir_req          (trk_dir_req),
      .dir_trk_req_ready    (dir_trk_req_ready),
      .trk_dir_kill         (trk_dir_kill),
      .dir_trk_rsp_valid    (dir_trk_rsp_valid),
      .dir_trk_rsp          (dir_trk_rsp),
      .trk_dir_lock         (trk_dir_lock),
      .dir_binv_start_valid (dir_binv_start_valid),
      .dir_binv_start       (dir_binv_start),
      .binv_dir_busy        (binv_dir_busy),
      .binv_dir_pin         (binv_dir_pin),
      .csr_dir_victim_enable(victim_enable),
      .dir_csr_scrub_done   (dir_csr_scrub_done),
      .dir_csr_ecc_valid    (unused_ecc_valid),
      .dir_csr_ecc          (unused_ecc),
      .dir_csr_vic_hit      (unused_vic_hit),
      .dir_csr_binv_ovf     (unused_binv_ovf),
      .dir_csr_binv_other   (unused_binv_other),
      .dir_trk_lost_valid   (unused_lost_valid),
      .dir_trk_lost         (unused_lost),
      .csr_dir_purge_valid  (csr_dir_purge_valid),
      .csr_dir_purge_set    (csr_dir_purge_set),
      .csr_dir_purge_core   (csr_dir_purge_core),
      .dir_csr_purge_ready  (dir_csr_purge_ready),
      .dir_csr_purge_done   (dir_csr_purge_done),
      .dir_csr_retire_valid (unused_retire_valid),
      .dir_csr_retire       (unused_retire),
      .dir_csr_retire_ovf   (unused_retire_ovf),
      .csr_dir_retire_free  ('0)
  );

  // ==========================================================================
  // Abstract trackers
  // ==========================================================================

  // A tracker holds one line from its first lookup to its completion. A
  // write stash answered DONE waits in STASH for the answer to its offer, and
  // after a decline sends its second operation from EVICT.
  typedef enum logic [2:0] {
    TRK_IDLE  = 3'h0,
    TRK_SENT  = 3'h1,
    TRK_HOLD  = 3'h2,
    TRK_RETRY = 3'h3,
    TRK_OWNER = 3'h4,
    TRK_STASH = 3'h5,
    TRK_EVICT = 3'h6
  } trk_phase_e;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'h0,
    SLOT_SNOOP    = 2'h1,
    SLOT_CLEARING = 2'h2
  } slot_phase_e;

  // Only the first HARNESS_TRK trackers send operations. The others and the
  // CompAck entries hold no lock.
  trk_phase_e                        trk_phase    [HARNESS_TRK];
  line_t                             trk_line     [HARNESS_TRK];
  req_op_e                           trk_opcode   [HARNESS_TRK];
  node_id_t                          trk_src      [HARNESS_TRK];
  loc_t                              trk_loc      [HARNESS_TRK];
  logic            [HARNESS_TRK-1:0] trk_second;

  slot_phase_e                       slot_phase   [   NUM_BINV];
  dir_binv_start_t                   slot_start   [   NUM_BINV];

  logic            [HARNESS_TRK-1:0] trk_active;
  logic            [HARNESS_TRK-1:0] trk_leaving;
  logic            [   NUM_BINV-1:0] slot_leaving;

  always_comb begin
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      trk_active[trk]  = (trk_phase[trk] != TRK_IDLE);
      trk_leaving[trk] = (trk_phase[trk] == TRK_HOLD) && complete[trk];
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_leaving[slot] = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED) &&
          (32'(dir_trk_rsp.slot) == slot);
    end
  end

  // Port request of the chosen agent
  logic      choice_is_slot;
  trk_idx_t  chosen_trk;
  binv_idx_t chosen_slot;
  logic      chosen_ready;

  assign choice_is_slot = (32'(choice) >= HARNESS_TRK);
  assign chosen_trk     = trk_idx_t'(choice);
  assign chosen_slot    = binv_idx_t'(32'(choice) - HARNESS_TRK);

  always_comb begin
    if (choice_is_slot) begin
      chosen_ready = (32'(choice) < NUM_AGENTS) && (slot_phase[chosen_slot] == SLOT_SNOOP);
    end else begin
      chosen_ready = (trk_phase[chosen_trk] == TRK_IDLE) ||
          (trk_phase[chosen_trk] == TRK_RETRY) || (trk_phase[chosen_trk] == TRK_EVICT);
    end
  end

  // A write stash that is sent again may go as its plain write from an I/O
  // requester, because the tracker reads the enable bit and the offline mask
  // at every send. The opposite change is never made.
  logic downgrade;

  assign downgrade = !choice_is_slot && (trk_phase[chosen_trk] == TRK_RETRY) &&
      op_is_stash_write(trk_opcode[chosen_trk]) &&
      (new_opcode == op_stash_plain(trk_opcode[chosen_trk]));

  assign trk_dir_req_valid = rst_n && present && chosen_ready;

  always_comb begin
    trk_dir_req = '0;
    if (choice_is_slot) begin
      trk_dir_req.op          = DIR_OP_CLEAR;
      trk_dir_req.slot        = chosen_slot;
      trk_dir_req.loc         = slot_start[chosen_slot].loc;
      trk_dir_req.line        = slot_start[chosen_slot].line;
      trk_dir_req.trk         = slot_start[chosen_slot].owner;
      trk_dir_req.owner_valid = slot_start[chosen_slot].owner_valid;
      trk_dir_req.client_ack  = slot_start[chosen_slot].owner_ack;
    end else if (trk_phase[chosen_trk] == TRK_IDLE) begin
      trk_dir_req.op     = DIR_OP_LOOKUP;
      trk_dir_req.trk    = chosen_trk;
      trk_dir_req.opcode = new_opcode;
      trk_dir_req.src_id = new_src;
      trk_dir_req.line   = new_line;
    end else if (downgrade) begin
      trk_dir_req.op     = DIR_OP_LOOKUP;
      trk_dir_req.trk    = chosen_trk;
      trk_dir_req.opcode = new_opcode;
      trk_dir_req.src_id = new_src;
      trk_dir_req.line   = trk_line[chosen_trk];
    end else begin
      trk_dir_req.op     = DIR_OP_LOOKUP;
      trk_dir_req.trk    = chosen_trk;
      trk_dir_req.opcode = trk_opcode[chosen_trk];
      trk_dir_req.src_id = trk_src[chosen_trk];
      trk_dir_req.line   = trk_line[chosen_trk];
    end
  end

  logic port_accept;
  logic new_lookup_accept;

  assign port_accept = trk_dir_req_valid && dir_trk_req_ready;
  assign new_lookup_accept = port_accept && !choice_is_slot && (trk_phase[chosen_trk] == TRK_IDLE);

  // Same-line order: an arrival whose line is held by another tracker or a
  // slot is chained, so its lookup is cancelled in the next cycle. A slot
  // started in the arrival cycle holds its line, and a tracker or slot that
  // leaves in that cycle does not.
  logic chained;

  always_comb begin
    chained = dir_binv_start_valid && (dir_binv_start.line == new_line);
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      if (trk_active[trk] && !trk_leaving[trk] && (trk_line[trk] == new_line)) begin
        chained = 1'b1;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if ((slot_phase[slot] != SLOT_FREE) && !slot_leaving[slot] &&
          (slot_start[slot].line == new_line)) begin
        chained = 1'b1;
      end
    end
  end

  logic     kill_q;
  trk_idx_t kill_trk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q     <= 1'b0;
      kill_trk_q <= '0;
    end else begin
      kill_q     <= new_lookup_accept && chained;
      kill_trk_q <= chosen_trk;
    end
  end

  assign trk_dir_kill = kill_q;

  // Requests as the specification lets requesters send them. A write stash
  // that goes ahead is looked up with its target core as the requester.
  always_comb begin
    if (trk_dir_req_valid && !choice_is_slot && (trk_phase[chosen_trk] == TRK_IDLE)) begin
      assume (32'(new_src) < NUM_REQ);
      assume (op_is_atomic(
          new_opcode
      ) || (op_is_core(
          new_opcode
      ) && (32'(new_src) < NUM_CORES)) || (op_is_io(
          new_opcode
      ) && (32'(new_src) >= NUM_CORES)) || (op_is_stash_write(
          new_opcode
      ) && (32'(new_src) < NUM_CORES)));
      if ((new_src == node_id_t'(ghost_core)) && (new_line == ghost_line) && ghost_holds) begin
        assume ((new_opcode != REQ_READ_SHARED) && (new_opcode != REQ_READ_UNIQUE));
      end
    end
    if (trk_dir_req_valid && downgrade) begin
      assume ((32'(new_src) >= NUM_CORES) && (32'(new_src) < NUM_REQ));
    end
  end

  // Tracker phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < HARNESS_TRK; trk++) begin
        trk_phase[trk]  <= TRK_IDLE;
        trk_loc[trk]    <= '0;
        trk_second[trk] <= 1'b0;
      end
    end else begin
      for (int trk = 0; trk < HARNESS_TRK; trk++) begin
        if (trk_leaving[trk]) begin
          trk_phase[trk]  <= TRK_IDLE;
          trk_loc[trk]    <= '0;
          trk_second[trk] <= 1'b0;
        end

        // Offer answer: an accept leaves the entry to t, a decline or an
        // offer not sent needs the Evict of t
        if ((trk_phase[trk] == TRK_STASH) && stash_answer[trk]) begin
          if (stash_accept[trk]) begin
            trk_phase[trk] <= TRK_HOLD;
          end else begin
            trk_phase[trk]  <= TRK_EVICT;
            trk_opcode[trk] <= REQ_EVICT;
            trk_second[trk] <= 1'b1;
          end
        end
      end

      if (port_accept && !choice_is_slot) begin
        trk_phase[chosen_trk] <= TRK_SENT;
        if ((trk_phase[chosen_trk] == TRK_IDLE) || downgrade) begin
          trk_opcode[chosen_trk] <= new_opcode;
          trk_src[chosen_trk]    <= new_src;
        end
        if (trk_phase[chosen_trk] == TRK_IDLE) begin
          trk_line[chosen_trk]   <= new_line;
          trk_second[chosen_trk] <= 1'b0;
        end
      end

      if (kill_q) begin
        trk_phase[kill_trk_q] <= TRK_IDLE;
      end

      if (dir_trk_rsp_valid) begin
        unique case (dir_trk_rsp.result)
          DIR_RES_DONE: begin
            trk_phase[dir_trk_rsp.trk] <= op_is_stash_write(trk_opcode[dir_trk_rsp.trk]) ?
                TRK_STASH : TRK_HOLD;
            trk_loc[dir_trk_rsp.trk] <= dir_trk_rsp.loc;
          end
          DIR_RES_PARK: begin
            trk_phase[dir_trk_rsp.trk] <= dir_trk_rsp.binv_owner ? TRK_OWNER : TRK_RETRY;
          end
          DIR_RES_CLEARED: begin
            if (dir_trk_rsp.owner_valid) begin
              trk_phase[dir_trk_rsp.trk] <= TRK_RETRY;
              trk_loc[dir_trk_rsp.trk]   <= dir_trk_rsp.loc;
            end
          end
          default: begin
            trk_phase[dir_trk_rsp.trk] <= TRK_RETRY;
          end
        endcase
      end
    end
  end

  // Locks of the trackers, and none from the CompAck table
  always_comb begin
    for (int index = 0; index < NUM_LOCK; index++) begin
      trk_dir_lock[index] = '0;
    end
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      trk_dir_lock[trk].loc = trk_loc[trk];
      trk_dir_lock[trk].set = line_set(trk_line[trk]);
    end
  end

  // ==========================================================================
  // Abstract back-invalidation slots
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        slot_phase[slot] <= SLOT_FREE;
        slot_start[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_leaving[slot]) begin
          slot_phase[slot] <= SLOT_FREE;
        end
      end
      if (port_accept && choice_is_slot) begin
        slot_phase[chosen_slot] <= SLOT_CLEARING;
      end
      if (dir_binv_start_valid) begin
        slot_phase[dir_binv_start.slot] <= SLOT_SNOOP;
        slot_start[dir_binv_start.slot] <= dir_binv_start;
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

  // ==========================================================================
  // Purge requests
  // ==========================================================================

  // A waiting purge holds its fields, and never names the ghost core, which
  // software takes offline only once it holds no line
  logic     purge_waiting_q;
  set_idx_t purge_set_q;
  core_id_t purge_core_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_waiting_q <= 1'b0;
      purge_set_q     <= '0;
      purge_core_q    <= '0;
    end else begin
      purge_waiting_q <= csr_dir_purge_valid && !dir_csr_purge_ready;
      purge_set_q     <= csr_dir_purge_set;
      purge_core_q    <= csr_dir_purge_core;
    end
  end

  assign csr_dir_purge_valid = rst_n && (purge_waiting_q || purge_offer);
  assign csr_dir_purge_set   = purge_waiting_q ? purge_set_q : purge_offer_set;
  assign csr_dir_purge_core  = purge_waiting_q ? purge_core_q : purge_offer_core;

  always_comb begin
    assume (purge_offer_core != ghost_core);
  end


  // ==========================================================================
  // Ghost holder
  // ==========================================================================

  // The ghost core holds the ghost line from a DONE answer that grants it a
  // copy, or from the accept of a write stash to it, until an answer sends it
  // an invalidating snoop, its own request ends with no copy, or a
  // back-invalidation of the line asks for its clear. A write stash to the
  // ghost core is its own request with no grant, which stands for the snoops
  // of the plain write that reach t.
  logic                    ghost_done;
  flow_t                   ghost_flow;
  logic  [HARNESS_TRK-1:0] stash_offered;
  logic  [HARNESS_TRK-1:0] stash_held;

  assign ghost_done = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
      (trk_line[dir_trk_rsp.trk] == ghost_line);
  assign ghost_flow = dir_trk_rsp.flow;

  // Write stashes of the ghost line, from the DONE of the stash lookup to the
  // answer of the second operation
  always_comb begin
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      stash_offered[trk] = (trk_phase[trk] == TRK_STASH) && (trk_line[trk] == ghost_line) &&
          (trk_src[trk] == node_id_t'(ghost_core));
      stash_held[trk] = (trk_line[trk] == ghost_line) &&
          ((trk_phase[trk] == TRK_STASH) || (trk_phase[trk] == TRK_EVICT) ||
           (trk_second[trk] && (trk_phase[trk] != TRK_IDLE) && (trk_phase[trk] != TRK_HOLD)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_holds <= 1'b0;
    end else begin
      if ((stash_offered & stash_answer & stash_accept) != '0) begin
        ghost_holds <= 1'b1;
      end
      if (ghost_done) begin
        if (trk_src[dir_trk_rsp.trk] == node_id_t'(ghost_core)) begin
          ghost_holds <= (ghost_flow.grant != ST_I);
        end else if (((ghost_flow.snp_op == SNP_UNIQUE) ||
                      (ghost_flow.snp_op == SNP_INVALIDATE) ||
                      (ghost_flow.snp_op == SNP_UNIQUE_FWD)) && (ghost_flow.snp_tgt != TGT_NONE)) begin
          ghost_holds <= 1'b0;
        end
      end
      if (port_accept && choice_is_slot && (slot_start[chosen_slot].line == ghost_line)) begin
        ghost_holds <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Committed directory view
  // ==========================================================================

  // The row array with the pending D4 write laid over it, and the victim
  // entries, which commit at the end of D3
  set_idx_t                ghost_set;
  tag_t                    ghost_tag;
  dir_row_t                bank_rows     [NUM_DIR_BANKS];
  dir_row_t                stored_row;
  entry_t   [NUM_WAYS-1:0] view_entries;
  logic     [NUM_WAYS-1:0] in_ways;
  logic     [ NUM_VIC-1:0] in_entries;
  state_t                  located_state;
  int                      located_count;

  assign ghost_set = line_set(ghost_line);
  assign ghost_tag = line_tag(ghost_line);

  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_bank_view
    assign bank_rows[bank] = u_dir.gen_bank[bank].u_ram.gen_flops.storage[mhn_dir_pkg::set_row(
        ghost_set
    )];
  end

  assign stored_row = bank_rows[mhn_dir_pkg::set_bank(ghost_set)];

  always_comb begin
    located_state = '0;
    located_count = 0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (u_dir.valid_d4 && (u_dir.set_d4 == ghost_set)) begin
        view_entries[way] = u_dir.write_row_d4.entries[way];
      end else begin
        view_entries[way] = stored_row.ways[way].entry;
      end
      in_ways[way] = (view_entries[way].fmt != FMT_INV) && (view_entries[way].tag == ghost_tag);
      if (in_ways[way]) begin
        located_state = {view_entries[way].fmt, view_entries[way].sharers};
        located_count = located_count + 1;
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      in_entries[index] = (u_dir.u_vic.entry_q[index].vstate != VIC_FREE) &&
          (u_dir.u_vic.entry_q[index].line == ghost_line);
      if (in_entries[index]) begin
        located_state = {u_dir.u_vic.entry_q[index].fmt, u_dir.u_vic.entry_q[index].sharers};
        located_count = located_count + 1;
      end
    end
  end

  // Pointer or coarse-group cover of the ghost core, from the entry format
  function automatic logic covers_ghost(state_t state, core_id_t core);
    logic [CORE_W-1:0] ptr0;
    logic [CORE_W-1:0] ptr1;
    logic [CORE_W-1:0] ptr2;
    ptr0 = state.sharers[CORE_W-1:0];
    ptr1 = state.sharers[2*CORE_W-1:CORE_W];
    ptr2 = state.sharers[3*CORE_W-1:2*CORE_W];
    unique case (state.fmt)
      FMT_EX, FMT_SH1: return ptr0 == core;
      FMT_SH2:         return (ptr0 == core) || (ptr1 == core);
      FMT_SH3:         return (ptr0 == core) || (ptr1 == core) || (ptr2 == core);
      FMT_COARSE:      return state.sharers[core[CORE_W-1:2]];
      default:         return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic checking;

  assign checking = rst_n && dir_csr_scrub_done;

  // Invariant 1: tracked in exactly one place, with a superset of holders
  always_ff @(posedge clk) begin
    if (checking) begin
      a_line_unique : assert (located_count <= 1);
      a_holder_tracked : assert (!ghost_holds || (located_count == 1));
      a_holder_covered : assert (!ghost_holds || covers_ghost(located_state, ghost_core));
    end
  end

  // One writer: an EX entry names the only core that may hold the line
  always_ff @(posedge clk) begin
    if (checking && ghost_holds && (located_state.fmt == FMT_EX)) begin
      a_one_writer : assert (located_state.sharers[CORE_W-1:0] == ghost_core);
    end
  end

  // A back-invalidation snoops every holder of its line
  always_ff @(posedge clk) begin
    if (checking && dir_binv_start_valid && (dir_binv_start.line == ghost_line) && ghost_holds) begin
      a_binv_covers : assert (covers_ghost(dir_binv_start.state, ghost_core));
    end
  end

  // A slot is started only while free, and an answer reaches only a tracker
  // that waits for one
  always_ff @(posedge clk) begin
    if (checking && dir_binv_start_valid) begin
      a_slot_free : assert (slot_phase[dir_binv_start.slot] == SLOT_FREE);
    end
    if (checking && dir_trk_rsp_valid && (dir_trk_rsp.result != DIR_RES_CLEARED)) begin
      a_rsp_client :
      assert ((32'(dir_trk_rsp.trk) < HARNESS_TRK) && (trk_phase[dir_trk_rsp.trk] == TRK_SENT));
    end
    if (checking && dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED)) begin
      a_cleared_slot : assert (slot_phase[dir_trk_rsp.slot] == SLOT_CLEARING);
    end
  end

  // A write stash to the ghost core keeps EX(t) until its offer is answered,
  // and a second operation never waits for a slot or parks
  logic stash_target_kept;

  always_comb begin
    stash_target_kept = 1'b1;
    if ((stash_offered != '0) &&
        ((located_count != 1) || (located_state.fmt != FMT_EX) ||
         (located_state.sharers[CORE_W-1:0] != ghost_core))) begin
      stash_target_kept = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      a_stash_target : assert (stash_target_kept);
    end
    if (checking && dir_trk_rsp_valid && (dir_trk_rsp.result != DIR_RES_CLEARED) &&
        (32'(dir_trk_rsp.trk) < HARNESS_TRK) && trk_second[dir_trk_rsp.trk] &&
        (trk_line[dir_trk_rsp.trk] == ghost_line)) begin
      a_second_answer :
      assert ((dir_trk_rsp.result == DIR_RES_DONE) || (dir_trk_rsp.result == DIR_RES_REPLAY));
    end
  end

  // Purge share: at most PURGE_SHARE - 1 tracker grants while a purge waits
  int purge_grants;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_grants <= 0;
    end else if (!csr_dir_purge_valid || dir_csr_purge_ready) begin
      purge_grants <= 0;
    end else if (port_accept) begin
      purge_grants <= purge_grants + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      a_purge_share : assert (purge_grants <= mhn_dir_pkg::PURGE_SHARE - 1);
      a_share_count : assert (purge_grants == int'(u_dir.share_count));
    end
  end

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================

`ifdef MHN_FV_STRENGTHEN
  // These hold in every reachable state and are proved with the rest. They
  // let k-induction close, because an arbitrary start state would otherwise
  // hold rows with bad check bits, retired ways, or a slot whose location no
  // longer holds its line.

  // Every stored way carries the check bits of its entry and a defined format
  logic [NUM_DIR_BANKS*DIR_BANK_ROWS*NUM_WAYS-1:0] check_good;

  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_check_bank
    for (genvar row = 0; row < DIR_BANK_ROWS; row++) begin : gen_check_row
      dir_row_t stored;

      assign stored = u_dir.gen_bank[bank].u_ram.gen_flops.storage[row];

      for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_check_way
        logic [ECC_W-1:0] expected;

        mhn_secded_enc #(
            .DATA_WIDTH (ENTRY_DATA_W),
            .CHECK_WIDTH(ECC_W)
        ) u_enc (
            .data (stored.ways[way].entry),
            .check(expected)
        );

        assign check_good[(bank*DIR_BANK_ROWS+row)*NUM_WAYS+way] =
            (stored.ways[way].check == expected) && (stored.ways[way].entry.fmt <= FMT_COARSE);
      end
    end
  end

  // Committed entries of every set, with the pending D4 write laid over the
  // row array
  entry_t   set_view   [NUM_SETS][NUM_WAYS];
  dir_row_t stored_rows[NUM_SETS];

  for (genvar set = 0; set < NUM_SETS; set++) begin : gen_set_view
    localparam int Bank = set % NUM_DIR_BANKS;
    localparam int Row = set / NUM_DIR_BANKS;

    dir_row_t stored;

    assign stored = u_dir.gen_bank[Bank].u_ram.gen_flops.storage[Row];
    assign stored_rows[set] = stored;

    for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_way_view
      assign set_view[set][way] = (u_dir.valid_d4 && (u_dir.set_d4 == set_idx_t'(set))) ?
          u_dir.write_row_d4.entries[way] : stored.ways[way].entry;
    end
  end

  // A busy slot names a location that still holds its line: a pinned way, or
  // a victim entry marked draining
  logic [NUM_BINV-1:0] slot_located;

  always_comb begin
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      entry_t way_entry;
      vic_entry_t vic_entry;
      way_entry = set_view[line_set(slot_start[slot].line)][WAY_W'(slot_start[slot].loc.index)];
      vic_entry = u_dir.u_vic.entry_q[VIC_W'(slot_start[slot].loc.index)];
      if (slot_start[slot].loc.in_vic) begin
        slot_located[slot] = (vic_entry.vstate == VIC_DRAINING) &&
            (vic_entry.line == slot_start[slot].line);
      end else begin
        slot_located[slot] = (way_entry.fmt != FMT_INV) &&
            (way_entry.tag == line_tag(slot_start[slot].line));
      end
    end
  end

  // A busy slot that keeps its location for an owner has that tracker parked
  // on it
  logic [NUM_BINV-1:0] slot_busy;
  logic [NUM_BINV-1:0] slot_owner_parked;

  always_comb begin
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_busy[slot] = (slot_phase[slot] != SLOT_FREE);
      slot_owner_parked[slot] = !slot_start[slot].owner_valid ||
          ((32'(slot_start[slot].owner) < HARNESS_TRK) &&
           (trk_phase[slot_start[slot].owner] == TRK_OWNER));
    end
  end

  // Victim entries, and the rows of D3 and D4, hold only defined states and
  // formats
  logic [NUM_VIC-1:0] entry_legal;
  logic               rows_legal;

  always_comb begin
    for (int index = 0; index < NUM_VIC; index++) begin
      entry_legal[index] = (u_dir.u_vic.entry_q[index].vstate != 2'h3) &&
          ((u_dir.u_vic.entry_q[index].vstate == VIC_FREE) ||
           (u_dir.u_vic.entry_q[index].fmt <= FMT_COARSE));
    end
    rows_legal = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (u_dir.valid_d3 && (u_dir.row_d3.entries[way].fmt > FMT_COARSE)) begin
        rows_legal = 1'b0;
      end
      if (u_dir.valid_d4 && (u_dir.write_row_d4.entries[way].fmt > FMT_COARSE)) begin
        rows_legal = 1'b0;
      end
    end
  end

  // Every operation in D0 to D3 belongs to a tracker that waits for its
  // answer, a slot that waits for its CLEARED, or the purge, and no client
  // has two operations in the pipeline. No row read finds a check error.
  logic                 [         3:0] stage_valid;
  mhn_dir_pkg::dir_stage_op_t          stage_op      [4];
  logic                                stages_owned;
  logic                                stages_single;

  assign stage_valid = {u_dir.valid_d3, u_dir.valid_d2, u_dir.valid_d1, u_dir.valid_d0};
  assign stage_op[0] = u_dir.op_d0;
  assign stage_op[1] = u_dir.op_d1;
  assign stage_op[2] = u_dir.op_d2;
  assign stage_op[3] = u_dir.op_d3;

  always_comb begin
    int trk_uses  [HARNESS_TRK];
    int slot_uses [NUM_BINV];
    binv_idx_t stage_slot;
    stages_owned  = 1'b1;
    stages_single = 1'b1;
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      trk_uses[trk] = 0;
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      slot_uses[slot] = 0;
    end
    for (int stage = 0; stage < 4; stage++) begin
      stage_slot = mhn_dir_pkg::info_clear(stage_op[stage].info).slot;
      if (stage_valid[stage]) begin
        unique case (stage_op[stage].op)
          DIR_OP_LOOKUP: begin
            if ((32'(stage_op[stage].trk) >= HARNESS_TRK) ||
                (trk_phase[stage_op[stage].trk] != TRK_SENT)) begin
              stages_owned = 1'b0;
            end else begin
              trk_uses[stage_op[stage].trk] = trk_uses[stage_op[stage].trk] + 1;
            end
          end
          DIR_OP_CLEAR: begin
            if (slot_phase[stage_slot] != SLOT_CLEARING) begin
              stages_owned = 1'b0;
            end
            slot_uses[stage_slot] = slot_uses[stage_slot] + 1;
          end
          DIR_OP_PURGE: begin
          end
          default: stages_owned = 1'b0;
        endcase
      end
    end
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      if (trk_uses[trk] > 1) begin
        stages_single = 1'b0;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_uses[slot] > 1) begin
        stages_single = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      a_stages_owned : assert (stages_owned);
      a_stages_single : assert (stages_single);
      a_no_check_error : assert (!u_dir.error_found_d2 || !u_dir.valid_d2);
      a_no_second_pass :
      assert (!u_dir.corrected_d2 && !u_dir.corrected_d3 && !u_dir.cancel_valid_q &&
              !u_dir.replay_d0 &&
              (!u_dir.valid_d0 || (u_dir.purge_d0 == (u_dir.op_d0.op == DIR_OP_PURGE))) &&
              (!u_dir.valid_d2 || (u_dir.retired_ways_d2 == '0)) &&
              (!u_dir.valid_d3 || (u_dir.bad_ways_d3 == '0)));
      a_kill_own : assert (!kill_q || (u_dir.valid_d0 && (u_dir.op_d0.op == DIR_OP_LOOKUP) &&
                                       (u_dir.op_d0.trk == kill_trk_q)));
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      a_check_bits : assert (check_good == '1);
      a_no_retire : assert (unused_retire_valid == '0);
      a_entry_legal : assert (entry_legal == '1);
      a_rows_legal : assert (rows_legal);
      a_slot_located : assert ((slot_busy & ~slot_located) == '0);
      a_slot_owner_parked : assert ((slot_busy & ~slot_owner_parked) == '0);
    end
  end

  // Nothing moves during the reset scrub, and the rows that it has passed
  // are invalid
  logic scrub_quiet;
  logic scrub_rows_done;

  always_comb begin
    scrub_quiet = !u_dir.valid_d0 && !u_dir.valid_d1 && !u_dir.valid_d2 && !u_dir.valid_d3 &&
        !u_dir.valid_d4 && !u_dir.cancel_valid_q && !kill_q && !ghost_holds &&
        !u_dir.claim_valid_q && !u_dir.u_vic.written_valid_q && !u_dir.u_vic.dropped_valid_q &&
        (u_dir.share_count == '0) && (purge_grants == 0);
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      if ((trk_phase[trk] != TRK_IDLE) || (trk_loc[trk] != '0)) begin
        scrub_quiet = 1'b0;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_phase[slot] != SLOT_FREE) begin
        scrub_quiet = 1'b0;
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      if (u_dir.u_vic.entry_q[index] != '0) begin
        scrub_quiet = 1'b0;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_scrub_bank
    logic [DIR_BANK_ROWS-1:0] row_scrubbed;

    for (genvar row = 0; row < DIR_BANK_ROWS; row++) begin : gen_scrub_row
      assign row_scrubbed[row] = (mhn_dir_pkg::bank_row_t'(row) >= u_dir.scrub_row_index) ||
          (u_dir.gen_bank[bank].u_ram.gen_flops.storage[row] == u_dir.scrub_row);
    end

    always_ff @(posedge clk) begin
      if (rst_n && !dir_csr_scrub_done) begin
        a_scrub_rows : assert (row_scrubbed == '1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !dir_csr_scrub_done) begin
      a_scrub_quiet : assert (scrub_quiet);
      a_scrub_purge : assert (!purge_waiting_q || (purge_core_q != ghost_core));
      a_scrub_report_idle :
      assert (!u_dir.report_busy && (u_dir.u_retire.slot_valid == '0) &&
              (unused_retire_valid == '0));
    end
  end

  // Every line is held in at most one place, not only the ghost line: the
  // victim match is kept as an index and relies on it
  logic sets_unique;
  logic entries_unique;
  logic entries_apart;

  always_comb begin
    sets_unique    = 1'b1;
    entries_unique = 1'b1;
    entries_apart  = 1'b1;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int other = way + 1; other < NUM_WAYS; other++) begin
          if ((set_view[set][way].fmt != FMT_INV) && (set_view[set][other].fmt != FMT_INV) &&
              (set_view[set][way].tag == set_view[set][other].tag)) begin
            sets_unique = 1'b0;
          end
        end
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      vic_entry_t held;
      held = u_dir.u_vic.entry_q[index];
      for (int other = index + 1; other < NUM_VIC; other++) begin
        if ((held.vstate != VIC_FREE) && (u_dir.u_vic.entry_q[other].vstate != VIC_FREE) &&
            (held.line == u_dir.u_vic.entry_q[other].line)) begin
          entries_unique = 1'b0;
        end
      end
      for (int way = 0; way < NUM_WAYS; way++) begin
        if ((held.vstate != VIC_FREE) && (set_view[line_set(held.line)][way].fmt != FMT_INV) &&
            (set_view[line_set(held.line)][way].tag == line_tag(held.line))) begin
          entries_apart = 1'b0;
        end
      end
    end
  end

  // A tracker waits on at most one slot, and no two busy slots hold one
  // location
  logic slots_apart;
  logic [HARNESS_TRK-1:0] owner_found;

  always_comb begin
    slots_apart = 1'b1;
    owner_found = '0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      for (int other = slot + 1; other < NUM_BINV; other++) begin
        if (slot_busy[slot] && slot_busy[other]) begin
          if (slot_start[slot].owner_valid && slot_start[other].owner_valid &&
              (slot_start[slot].owner == slot_start[other].owner)) begin
            slots_apart = 1'b0;
          end
          if (slot_start[slot].loc.in_vic && slot_start[other].loc.in_vic &&
              (VIC_W'(slot_start[slot].loc.index) == VIC_W'(slot_start[other].loc.index))) begin
            slots_apart = 1'b0;
          end
          if (!slot_start[slot].loc.in_vic && !slot_start[other].loc.in_vic &&
              (WAY_W'(slot_start[slot].loc.index) == WAY_W'(slot_start[other].loc.index)) &&
              (line_set(slot_start[slot].line) == line_set(slot_start[other].line))) begin
            slots_apart = 1'b0;
          end
        end
      end
      for (int trk = 0; trk < HARNESS_TRK; trk++) begin
        if (slot_busy[slot] && slot_start[slot].owner_valid && !slot_start[slot].owner_ack &&
            (32'(slot_start[slot].owner) == trk)) begin
          owner_found[trk] = 1'b1;
        end
      end
    end
  end

  // Every draining victim entry is the location of a busy slot
  logic [NUM_VIC-1:0] drain_pinned;

  always_comb begin
    for (int index = 0; index < NUM_VIC; index++) begin
      drain_pinned[index] = (u_dir.u_vic.entry_q[index].vstate != VIC_DRAINING);
      for (int slot = 0; slot < NUM_BINV; slot++) begin
        if (slot_busy[slot] && slot_start[slot].loc.in_vic &&
            (VIC_W'(slot_start[slot].loc.index) == VIC_W'(index))) begin
          drain_pinned[index] = 1'b1;
        end
      end
    end
  end

  // The ghost core holds nothing once the clear of its line is sent
  logic ghost_clearing;

  always_comb begin
    ghost_clearing = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if ((slot_phase[slot] == SLOT_CLEARING) && (slot_start[slot].line == ghost_line)) begin
        ghost_clearing = 1'b1;
      end
    end
  end

  logic [HARNESS_TRK-1:0] owner_waiting;

  always_comb begin
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      owner_waiting[trk] = (trk_phase[trk] == TRK_OWNER);
    end
  end

  // No two trackers hold one line, apart from an arrival that is being
  // cancelled as chained
  logic trackers_apart;

  always_comb begin
    trackers_apart = 1'b1;
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      for (int other = trk + 1; other < HARNESS_TRK; other++) begin
        if (trk_active[trk] && trk_active[other] && (trk_line[trk] == trk_line[other]) &&
            !(kill_q && ((32'(kill_trk_q) == trk) || (32'(kill_trk_q) == other)))) begin
          trackers_apart = 1'b0;
        end
      end
    end
  end

  // A write stash of the ghost line keeps its entry, EX of its target or
  // purged, at its own lock. No other tracker or slot holds the line, and the
  // lock masks of the other operations in D2 and D3 hold the lock.
  logic stash_kept;

  always_comb begin
    mhn_dir_pkg::vic_match_t vic_d3;
    loc_t                    lock;
    logic                    own_d2;
    logic                    own_d3;
    vic_d3     = u_dir.vic_match_d3;
    stash_kept = 1'b1;
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      lock   = trk_loc[trk];
      own_d2 = (u_dir.op_d2.op == DIR_OP_LOOKUP) && (32'(u_dir.op_d2.trk) == trk);
      own_d3 = (u_dir.op_d3.op == DIR_OP_LOOKUP) && (32'(u_dir.op_d3.trk) == trk);
      if (stash_held[trk]) begin
        if (trk_second[trk] && (trk_phase[trk] != TRK_EVICT) && (trk_phase[trk] != TRK_SENT) &&
            (trk_phase[trk] != TRK_RETRY)) begin
          stash_kept = 1'b0;
        end
        if ((located_count != 0) &&
            ((located_state.fmt != FMT_EX) ||
             (located_state.sharers[CORE_W-1:0] != trk_src[trk][CORE_W-1:0]) || !lock.valid ||
             (lock.in_vic && !in_entries[VIC_W'(lock.index)]) ||
             (!lock.in_vic && !in_ways[WAY_W'(lock.index)]))) begin
          stash_kept = 1'b0;
        end
        if ((trk_src[trk] == node_id_t'(ghost_core)) && (located_count != 1)) begin
          stash_kept = 1'b0;
        end
        for (int other = 0; other < HARNESS_TRK; other++) begin
          if ((other != trk) && trk_active[other] && (trk_line[other] == ghost_line) &&
              !(kill_q && (32'(kill_trk_q) == other))) begin
            stash_kept = 1'b0;
          end
        end
        for (int slot = 0; slot < NUM_BINV; slot++) begin
          if (slot_busy[slot] && (slot_start[slot].line == ghost_line)) begin
            stash_kept = 1'b0;
          end
        end
        if (lock.valid && lock.in_vic) begin
          if (u_dir.valid_d2 && !own_d2 && !u_dir.locked_entries_d2[VIC_W'(lock.index)]) begin
            stash_kept = 1'b0;
          end
          if (u_dir.valid_d3 && !own_d3 &&
              ((vic_d3.target_valid && !vic_d3.target_taken &&
                (vic_d3.target_index == VIC_W'(lock.index))) ||
               (vic_d3.refill_valid && (vic_d3.refill_index == VIC_W'(lock.index))) ||
               (vic_d3.free_valid && (vic_d3.free_index == VIC_W'(lock.index))))) begin
            stash_kept = 1'b0;
          end
        end
        if (lock.valid && !lock.in_vic) begin
          if (u_dir.valid_d2 && !own_d2 && (u_dir.set_d2 == ghost_set) &&
              !u_dir.locked_ways_d2[WAY_W'(lock.index)]) begin
            stash_kept = 1'b0;
          end
          if (u_dir.valid_d3 && !own_d3 && (u_dir.set_d3 == ghost_set) &&
              !u_dir.locked_ways_d3[WAY_W'(lock.index)]) begin
            stash_kept = 1'b0;
          end
        end
      end
    end
  end

  // Every operation in the pipeline carries the fields of its tracker or
  // slot, and no purge names the ghost core
  logic stages_match;
  logic trackers_legal;

  always_comb begin
    mhn_dir_pkg::lookup_info_t stage_lookup;
    mhn_dir_pkg::clear_info_t  stage_clear;
    stages_match = 1'b1;
    for (int stage = 0; stage < 4; stage++) begin
      stage_lookup = mhn_dir_pkg::info_lookup(stage_op[stage].info);
      stage_clear  = mhn_dir_pkg::info_clear(stage_op[stage].info);
      if (stage_valid[stage]) begin
        unique case (stage_op[stage].op)
          DIR_OP_LOOKUP: begin
            if ((stage_op[stage].line != trk_line[stage_op[stage].trk]) ||
                (stage_lookup.opcode != trk_opcode[stage_op[stage].trk]) ||
                (stage_lookup.src_id != trk_src[stage_op[stage].trk]) ||
                stage_op[stage].client_ack) begin
              stages_match = 1'b0;
            end
          end
          DIR_OP_CLEAR: begin
            if ((stage_op[stage].line != slot_start[stage_clear.slot].line) ||
                (stage_clear.loc != slot_start[stage_clear.slot].loc) ||
                (stage_clear.owner_valid != slot_start[stage_clear.slot].owner_valid) ||
                (stage_op[stage].trk != slot_start[stage_clear.slot].owner) ||
                (stage_op[stage].client_ack != slot_start[stage_clear.slot].owner_ack)) begin
              stages_match = 1'b0;
            end
          end
          DIR_OP_PURGE: begin
            if (mhn_dir_pkg::info_core(stage_op[stage].info) == ghost_core) begin
              stages_match = 1'b0;
            end
          end
          default: begin
          end
        endcase
      end
    end
    if (purge_waiting_q && (purge_core_q == ghost_core)) begin
      stages_match = 1'b0;
    end
    trackers_legal = 1'b1;
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      if (trk_active[trk] && !((32'(trk_src[trk]) < NUM_REQ) &&
                               (op_is_atomic(trk_opcode[trk]) ||
                                (op_is_core(trk_opcode[trk]) && (32'(trk_src[trk]) < NUM_CORES)) ||
                                (op_is_io(trk_opcode[trk]) && (32'(trk_src[trk]) >= NUM_CORES)) ||
                                (op_is_stash_write(trk_opcode[trk]) &&
                                 (32'(trk_src[trk]) < NUM_CORES))))) begin
        trackers_legal = 1'b0;
      end
      if (((trk_phase[trk] == TRK_STASH) && !op_is_stash_write(trk_opcode[trk])) ||
          (trk_active[trk] && trk_second[trk] && (trk_opcode[trk] != REQ_EVICT))) begin
        trackers_legal = 1'b0;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_busy[slot] && (slot_start[slot].owner_ack || !slot_start[slot].loc.valid ||
                              (!slot_start[slot].loc.in_vic &&
                               (32'(slot_start[slot].loc.index) >= NUM_WAYS)))) begin
        trackers_legal = 1'b0;
      end
    end
  end

  // Rows in flight equal the stored rows of their sets, which no write
  // reaches while they are read, because no two operations in D0 to D4
  // share a set, and D0 and D4 never share a bank
  logic                    rows_current;
  logic                    sets_apart;
  logic [             4:0] set_valid;
  set_idx_t                stage_set [5];
  mhn_dir_pkg::dir_data_row_t stored_d3;

  assign set_valid = {u_dir.valid_d4, stage_valid};
  assign stage_set[0] = u_dir.set_d0;
  assign stage_set[1] = u_dir.set_d1;
  assign stage_set[2] = u_dir.set_d2;
  assign stage_set[3] = u_dir.set_d3;
  assign stage_set[4] = u_dir.set_d4;

  always_comb begin
    stored_d3.plru = stored_rows[u_dir.set_d3].plru;
    for (int way = 0; way < NUM_WAYS; way++) begin
      stored_d3.entries[way] = stored_rows[u_dir.set_d3].ways[way].entry;
    end
    rows_current = 1'b1;
    if (u_dir.valid_d1 && (u_dir.ram_read_data != stored_rows[u_dir.set_d1])) begin
      rows_current = 1'b0;
    end
    if (u_dir.valid_d2 && (u_dir.read_row_d2 != stored_rows[u_dir.set_d2])) begin
      rows_current = 1'b0;
    end
    if (u_dir.valid_d3 && (u_dir.row_d3 != stored_d3)) begin
      rows_current = 1'b0;
    end
    sets_apart = !(u_dir.valid_d0 && u_dir.valid_d4 &&
                   (mhn_dir_pkg::set_bank(u_dir.set_d0) == mhn_dir_pkg::set_bank(u_dir.set_d4)));
    for (int stage = 0; stage < 5; stage++) begin
      for (int other = stage + 1; other < 5; other++) begin
        if (set_valid[stage] && set_valid[other] && (stage_set[stage] == stage_set[other])) begin
          sets_apart = 1'b0;
        end
      end
    end
  end

  // The matches carried to D2 and D3 agree with the row and the victim
  // entries, unless the commit ahead took the victim entry
  logic matches_current;

  always_comb begin
    logic   [NUM_WAYS-1:0] way_hits;
    logic   [NUM_WAYS-1:0] free_ways_d3;
    logic   [NUM_WAYS-1:0] pins_d3;
    flow_t                 miss_flow_d3;
    logic                  entry_held_d2;
    logic                  entry_held_d3;
    vic_entry_t            hit_entry_d2;
    vic_entry_t            hit_entry_d3;
    mhn_dir_pkg::vic_match_t vic_d3;
    matches_current = 1'b1;
    entry_held_d2   = 1'b0;
    entry_held_d3   = 1'b0;
    for (int index = 0; index < NUM_VIC; index++) begin
      if ((u_dir.u_vic.entry_q[index].vstate != VIC_FREE) &&
          (u_dir.u_vic.entry_q[index].line == u_dir.op_d2.line)) begin
        entry_held_d2 = 1'b1;
      end
      if ((u_dir.u_vic.entry_q[index].vstate != VIC_FREE) &&
          (u_dir.u_vic.entry_q[index].line == u_dir.op_d3.line)) begin
        entry_held_d3 = 1'b1;
      end
    end
    hit_entry_d2 = u_dir.u_vic.entry_q[u_dir.u_vic.match_index_q];
    if (u_dir.valid_d2 && (u_dir.op_d2.op != DIR_OP_PURGE)) begin
      if (u_dir.vic_hit_d2 != entry_held_d2) begin
        matches_current = 1'b0;
      end
      if (u_dir.vic_hit_d2 && (hit_entry_d2.line != u_dir.op_d2.line)) begin
        matches_current = 1'b0;
      end
    end
    vic_d3 = u_dir.vic_match_d3;
    hit_entry_d3 = u_dir.u_vic.entry_q[vic_d3.hit_index];
    for (int way = 0; way < NUM_WAYS; way++) begin
      way_hits[way] = (u_dir.row_d3.entries[way].fmt != FMT_INV) &&
          (u_dir.row_d3.entries[way].tag == line_tag(u_dir.op_d3.line));
      free_ways_d3[way] = (u_dir.row_d3.entries[way].fmt == FMT_INV) && !u_dir.locked_ways_d3[way];
    end
    pins_d3 = '0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_busy[slot] && !slot_start[slot].loc.in_vic &&
          (line_set(slot_start[slot].line) == u_dir.set_d3)) begin
        pins_d3[WAY_W'(slot_start[slot].loc.index)] = 1'b1;
      end
    end
    if (u_dir.valid_d3) begin
      if (u_dir.pinned_ways_d3 != pins_d3) begin
        matches_current = 1'b0;
      end
      if (vic_d3.free_valid && (u_dir.u_vic.entry_q[vic_d3.free_index].vstate != VIC_FREE)) begin
        matches_current = 1'b0;
      end
      if (vic_d3.refill_valid &&
          ((u_dir.u_vic.entry_q[vic_d3.refill_index].vstate != VIC_VALID) ||
           (line_set(u_dir.u_vic.entry_q[vic_d3.refill_index].line) != u_dir.set_d3))) begin
        matches_current = 1'b0;
      end
    end
    if (u_dir.valid_d3 && (u_dir.op_d3.op == DIR_OP_LOOKUP)) begin
      if (u_dir.match_d3.free_valid != (free_ways_d3 != '0)) begin
        matches_current = 1'b0;
      end
      if (u_dir.match_d3.free_valid && !free_ways_d3[u_dir.match_d3.free_way]) begin
        matches_current = 1'b0;
      end
      if (u_dir.match_d3.evict_valid &&
          (u_dir.locked_ways_d3[u_dir.match_d3.evict_way] ||
           u_dir.pinned_ways_d3[u_dir.match_d3.evict_way] ||
           (!u_dir.match_d3.free_valid &&
            (u_dir.row_d3.entries[u_dir.match_d3.evict_way].fmt == FMT_INV)))) begin
        matches_current = 1'b0;
      end
      miss_flow_d3 = flow_decode(mhn_dir_pkg::info_lookup(u_dir.op_d3.info).opcode,
                                 state_t'{fmt: FMT_INV, sharers: '0},
                                 mhn_dir_pkg::info_lookup(u_dir.op_d3.info).src_id);
      if (u_dir.match_d3.miss_allocates != (miss_flow_d3.next.fmt != FMT_INV)) begin
        matches_current = 1'b0;
      end
      if (!u_dir.match_d3.hit && !vic_d3.hit && (u_dir.match_d3.prior != '0)) begin
        matches_current = 1'b0;
      end
      if (u_dir.match_d3.pinned != ((way_hits & pins_d3) != '0)) begin
        matches_current = 1'b0;
      end
      if (u_dir.match_d3.hit != (way_hits != '0)) begin
        matches_current = 1'b0;
      end
      if (u_dir.match_d3.hit && (!way_hits[u_dir.match_d3.way] ||
                                 (u_dir.match_d3.prior !=
                                  {u_dir.row_d3.entries[u_dir.match_d3.way].fmt,
                                   u_dir.row_d3.entries[u_dir.match_d3.way].sharers}))) begin
        matches_current = 1'b0;
      end
      if (!vic_d3.hit && entry_held_d3) begin
        matches_current = 1'b0;
      end
      if (vic_d3.hit && !vic_d3.hit_taken &&
          ((hit_entry_d3.vstate == VIC_FREE) || (hit_entry_d3.line != u_dir.op_d3.line) ||
           (vic_d3.draining != (hit_entry_d3.vstate == VIC_DRAINING)) ||
           (!u_dir.match_d3.hit &&
            (u_dir.match_d3.prior != {hit_entry_d3.fmt, hit_entry_d3.sharers})))) begin
        matches_current = 1'b0;
      end
    end
  end

  // Every line in the directory and the harness is one of the lines that
  // the harness sends, which differ in the key bits only
  logic keys_small;

  always_comb begin
    keys_small = 1'b1;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if ((set_view[set][way].fmt != FMT_INV) &&
            ((line_t'({set_view[set][way].tag, set_idx_t'(set)}) >> LINE_KEY_W) != '0)) begin
          keys_small = 1'b0;
        end
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      if ((u_dir.u_vic.entry_q[index].vstate != VIC_FREE) &&
          ((u_dir.u_vic.entry_q[index].line >> LINE_KEY_W) != '0)) begin
        keys_small = 1'b0;
      end
    end
    for (int trk = 0; trk < HARNESS_TRK; trk++) begin
      if (trk_active[trk] && ((trk_line[trk] >> LINE_KEY_W) != '0)) begin
        keys_small = 1'b0;
      end
    end
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      if (slot_busy[slot] && ((slot_start[slot].line >> LINE_KEY_W) != '0)) begin
        keys_small = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      a_sets_unique : assert (sets_unique);
      a_keys_small : assert (keys_small);
      a_matches_current : assert (matches_current);
      a_rows_current : assert (rows_current);
      a_sets_apart : assert (sets_apart);
      a_stages_match : assert (stages_match);
      a_stash_kept : assert (stash_kept);
      a_trackers_apart : assert (trackers_apart);
      a_trackers_legal : assert (trackers_legal);
      a_entries_unique : assert (entries_unique);
      a_entries_apart : assert (entries_apart);
      a_slots_apart : assert (slots_apart);
      a_owner_slot : assert ((owner_waiting & ~owner_found) == '0);
      a_drain_pinned : assert (drain_pinned == '1);
      a_ghost_clearing : assert (!(ghost_holds && ghost_clearing));
      a_report_idle : assert (!u_dir.report_busy && (u_dir.u_retire.slot_valid == '0));
    end
  end
`endif

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (checking) begin
      c_answer : cover (dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE));
      c_held : cover (ghost_holds);
      c_purge : cover (dir_csr_purge_done && (purge_grants == 0));
    end
  end

  // The rules of the move runs send no write stash
`ifndef MHN_FV_GUIDE
`ifndef MHN_FV_ONE_SET
  always_ff @(posedge clk) begin
    if (checking) begin
      c_stash_done :
      cover (dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
             op_is_stash_write(trk_opcode[dir_trk_rsp.trk]));
      c_stash_holder :
      cover (ghost_done && ghost_holds && op_is_stash_write(trk_opcode[dir_trk_rsp.trk]) &&
             (trk_src[dir_trk_rsp.trk] == node_id_t'(ghost_core)));
      c_stash_accepted : cover ((stash_offered & stash_answer & stash_accept) != '0);
      c_stash_evicted :
      cover (dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
             trk_second[dir_trk_rsp.trk]);
    end
  end
`endif
`endif

`ifdef MHN_FV_ONE_SET
  // The reach run of the moves keeps to one set, two cores and three
  // opcodes, so that the solver reaches them within its time. A cover
  // reached under these rules is reached without them too.
  always_comb begin
    assume (ghost_key == '0);
    assume (ghost_core == '0);
    assume (line_set(new_line) == '0);
    assume (new_src < node_id_t'(2));
    assume ((new_opcode == REQ_READ_SHARED) || (new_opcode == REQ_READ_UNIQUE) ||
            (new_opcode == REQ_EVICT));
    assume (purge_offer_set == '0);
    assume (purge_offer_core == core_id_t'(1));
  end

`endif

`ifdef MHN_FV_DEEP
  // Moves decided in D3, and the purge that waits across a promotion of its
  // set until it is done itself
  logic     demote_d3;
  logic     swap_d3;
  logic     refill_d3;
  logic     promote_d3;
  logic     ghost_cleared;
  logic     purge_crossed_q;

  assign demote_d3 = u_dir.valid_d3 && u_dir.u_update.demote_now;
  assign swap_d3 = u_dir.valid_d3 && u_dir.u_update.promote_swap;
  assign refill_d3 = u_dir.valid_d3 && u_dir.u_update.refill;
  assign promote_d3 = swap_d3 || refill_d3 ||
      (u_dir.valid_d3 && u_dir.u_update.promote_free);
  assign ghost_cleared = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_CLEARED) &&
      (slot_start[dir_trk_rsp.slot].line == ghost_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_crossed_q <= 1'b0;
    end else if (dir_csr_purge_done) begin
      purge_crossed_q <= 1'b0;
    end else if (promote_d3 && csr_dir_purge_valid && (csr_dir_purge_set == u_dir.set_d3)) begin
      purge_crossed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      c_demoted : cover (ghost_holds && demote_d3 && (u_dir.u_update.evicted_line == ghost_line));
      c_swapped : cover (ghost_holds && swap_d3 && (u_dir.op_d3.line == ghost_line));
      c_refilled : cover (ghost_holds && refill_d3 && (u_dir.refill_entry_d3.line == ghost_line));
      c_cleared : cover (ghost_cleared);
    end
  end

`ifdef MHN_FV_CROSS
  // A purge done after crossing a promotion lies at 28 cycles, which only
  // the guided reach of the cut harness gets to in its time
  always_ff @(posedge clk) begin
    if (checking) begin
      c_purge_crossed : cover (dir_csr_purge_done && purge_crossed_q);
    end
  end
`endif

`endif

`ifdef MHN_FV_CUT
  // ==========================================================================
  // Cut stimulus
  // ==========================================================================

  // The ghost line sits in set 0, because sets differ only in their bank
  // and row, and every row is scrubbed before the first check. Requesters
  // are cores 0 to 7, in two coarse groups, and I/O nodes 64 to 71.
  always_comb begin
    assume (line_set(ghost_line) == set_idx_t'(0));
    assume (new_src[CORE_W-1:3] == '0);
    assume (ghost_core[CORE_W-1:3] == '0);
    assume (purge_offer_core[CORE_W-1:3] == '0);
  end

`ifdef MHN_FV_GUIDE
  // Reach guide: the new lookups follow one of three scripts, with their
  // timing left free. Lines 1 and 2 share the ghost set, and the core of each
  // lookup other than the first is not the ghost core.
  //   demote:  ghost, 1, 2 (ghost demoted), Evict of 1 (ghost refilled)
  //   swap:    ghost, 1, 2 (ghost demoted), ReadShared of ghost (swap)
  //   clear:   ghost, 1, 2 with the victim directory disabled (ghost
  //            back-invalidated in place)
  typedef enum logic [1:0] {
    GUIDE_DEMOTE = 2'h0,
    GUIDE_SWAP   = 2'h1,
    GUIDE_CLEAR  = 2'h2
  } guide_e;

  guide_e                  guide;
  logic   [           2:0] guide_count;
  logic   [LINE_KEY_W-1:0] guide_key;
  req_op_e                 guide_opcode;
  core_id_t                guide_core;

  always_ff @(posedge clk) begin
    guide <= guide;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guide_count <= '0;
    end else if (new_lookup_accept && (guide_count != 3'h7)) begin
      guide_count <= guide_count + 3'h1;
    end
  end

  always_comb begin
    guide_key    = ghost_key;
    guide_opcode = REQ_READ_UNIQUE;
    guide_core   = ghost_core ^ core_id_t'(1);
    unique case (guide_count)
      3'h0: guide_core = ghost_core;
      3'h1: guide_key = ghost_key ^ LINE_KEY_W'(1 << SET_W);
      3'h2: guide_key = ghost_key ^ LINE_KEY_W'(2 << SET_W);
      default: begin
        if (guide == GUIDE_DEMOTE) begin
          guide_key    = ghost_key ^ LINE_KEY_W'(1 << SET_W);
          guide_opcode = REQ_EVICT;
        end else begin
          guide_opcode = REQ_READ_SHARED;
          guide_core   = ghost_core ^ core_id_t'(2);
        end
      end
    endcase
  end

  always_comb begin
    assume (guide <= GUIDE_CLEAR);
    assume (victim_enable == (guide != GUIDE_CLEAR));
    assume (!purge_offer || ((guide == GUIDE_DEMOTE) && (purge_offer_set == ghost_set)));
    assume (!choice_is_slot || (guide == GUIDE_CLEAR));
    assume (guide_count <= ((guide == GUIDE_CLEAR) ? 3'h3 : 3'h4));
    if (!choice_is_slot) begin
      assume (new_key == guide_key);
      assume (new_opcode == guide_opcode);
      assume (new_src == node_id_t'(guide_core));
    end
  end
`endif

`ifdef MHN_FV_STASH_GUIDE
  // Stash guide: write stashes of the ghost line to the ghost core or one
  // other core, and purges of that other core on the ghost set, which the
  // second operation of a declined stash then finds done
  always_comb begin
    assume (!choice_is_slot);
    assume (new_key == ghost_key);
    assume (new_opcode == REQ_WRITE_UNIQUE_FULL_STASH);
    assume ((new_src == node_id_t'(ghost_core)) ||
            (new_src == node_id_t'(ghost_core ^ core_id_t'(1))));
    assume (!purge_offer ||
            ((purge_offer_set == ghost_set) && (purge_offer_core == (ghost_core ^ core_id_t'(1)))));
  end

  always_ff @(posedge clk) begin
    if (checking) begin
      c_stash_purged :
      cover (dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
             trk_second[dir_trk_rsp.trk] && (dir_trk_rsp.prior.fmt == FMT_INV));
    end
  end
`endif
`endif

endmodule
