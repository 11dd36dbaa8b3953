// ============================================================================
// mhn_dir_prop.sv : Tracking and ownership properties of the directory
// ============================================================================

module mhn_dir_prop
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           trk_dir_req_valid,
    input trk_dir_req_t                   trk_dir_req,
    input logic                           dir_trk_req_ready,
    input logic                           dir_trk_rsp_valid,
    input dir_trk_rsp_t                   dir_trk_rsp,
    input logic                           dir_binv_start_valid,
    input dir_binv_start_t                dir_binv_start,
    input logic                           purge_accept,
    input core_id_t                       purge_core,
    input logic                           valid_d3,
    input dir_stage_op_t                  op_d3,
    input dir_data_row_t                  row_d3,
    input logic            [NUM_WAYS-1:0] bad_ways_d3,
    input vic_entry_t                     vic_entries         [NUM_VIC],
    input binv_pin_t                      binv_dir_pin        [NUM_BINV],
    input logic                           dir_csr_scrub_done
);

  // ==========================================================================
  // Holders
  // ==========================================================================

  // Cores that may hold each line, as the answers of the directory leave
  // them: a DONE answer grants its requester what flow.grant says, and an
  // invalidating snoop removes every other core. The clear of a
  // back-invalidation empties the line, and a purged core holds nothing.
  typedef logic [NUM_CORES-1:0] core_mask_t;

  core_mask_t holders[line_t];

  function automatic logic covers(state_t state, core_id_t core);
    logic [CORE_W-1:0] ptr0;
    logic [CORE_W-1:0] ptr1;
    logic [CORE_W-1:0] ptr2;
    ptr0 = state.sharers[CORE_W-1:0];
    ptr1 = state.sharers[2*CORE_W-1:CORE_W];
    ptr2 = state.sharers[3*CORE_W-1:2*CORE_W];
    case (state.fmt)
      FMT_EX, FMT_SH1: return ptr0 == core;
      FMT_SH2:         return (ptr0 == core) || (ptr1 == core);
      FMT_SH3:         return (ptr0 == core) || (ptr1 == core) || (ptr2 == core);
      FMT_COARSE:      return state.sharers[core[CORE_W-1:2]];
      default:         return 1'b0;
    endcase
  endfunction

  function automatic core_mask_t covered(state_t state);
    core_mask_t mask;
    for (int core = 0; core < NUM_CORES; core++) begin
      mask[core] = covers(state, core_id_t'(core));
    end
    return mask;
  endfunction

  function automatic core_mask_t holders_of(line_t line);
    return holders.exists(line) ? holders[line] : '0;
  endfunction

  logic  uncorrectable_d3;
  logic  done_lookup;
  flow_t flow;

  assign uncorrectable_d3 = valid_d3 && (bad_ways_d3 != '0);
  assign done_lookup = dir_trk_rsp_valid && (dir_trk_rsp.result == DIR_RES_DONE) &&
      (op_d3.op == DIR_OP_LOOKUP);
  assign flow = dir_trk_rsp.flow;

  // Lines of a set with an uncorrectable way are lost, as the specification
  // allows, so their holders are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    core_mask_t   mask;
    line_t        line;
    lookup_info_t lookup;
    if (!rst_n) begin
      holders.delete();
    end else begin
      if (uncorrectable_d3) begin
        foreach (holders[key]) begin
          if (line_set(key) == line_set(op_d3.line)) begin
            holders.delete(key);
          end
        end
      end else if (done_lookup) begin
        mask = holders_of(op_d3.line);
        if (((flow.snp_op == SNP_UNIQUE) || (flow.snp_op == SNP_INVALIDATE) ||
             (flow.snp_op == SNP_UNIQUE_FWD)) && (flow.snp_tgt != TGT_NONE)) begin
          mask = '0;
        end
        lookup = info_lookup(op_d3.info);
        if (32'(lookup.src_id) < NUM_CORES) begin
          mask[lookup.src_id[CORE_W-1:0]] = (flow.grant != ST_I);
        end
        holders[op_d3.line] = mask;
      end
      if (trk_dir_req_valid && dir_trk_req_ready && (trk_dir_req.op == DIR_OP_CLEAR)) begin
        line = trk_dir_req.line;
        holders.delete(line);
      end
      if (purge_accept) begin
        foreach (holders[key]) begin
          holders[key][purge_core] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Location of the line in D3
  // ==========================================================================

  // The row and the victim entries as the D3 decision sees them, before its
  // own commit
  int         located_count;
  state_t     located_state;
  logic       checked_d3;
  core_mask_t holders_d3;

  always_comb begin
    located_count = 0;
    located_state = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if ((row_d3.entries[way].fmt != FMT_INV) && (row_d3.entries[way].tag == line_tag(
              op_d3.line
          ))) begin
        located_count = located_count + 1;
        located_state = {row_d3.entries[way].fmt, row_d3.entries[way].sharers};
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      if ((vic_entries[index].vstate != VIC_FREE) && (vic_entries[index].line == op_d3.line)) begin
        located_count = located_count + 1;
        located_state = {vic_entries[index].fmt, vic_entries[index].sharers};
      end
    end
  end

  assign checked_d3 = valid_d3 && (op_d3.op != DIR_OP_PURGE) && !uncorrectable_d3;
  assign holders_d3 = holders_of(op_d3.line);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Invariant 1: a line is in at most one place, in exactly one while a core
  // may hold it, and its entry covers every such core
  a_line_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) checked_d3 |-> located_count <= 1);

  a_holder_tracked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      checked_d3 && (holders_d3 != '0) |-> located_count == 1);

  a_holder_covered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      checked_d3 |-> (holders_d3 & ~covered(
      located_state
  )) == '0);

  // One writer: an EX entry leaves no holder beside its owner
  a_one_writer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      checked_d3 && (located_state.fmt == FMT_EX) |->
      (holders_d3 & ~(core_mask_t'(1) << located_state.sharers[CORE_W-1:0])) == '0);

  // A back-invalidation snoops every holder of its line
  a_binv_covers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_binv_start_valid |-> (holders_of(
      dir_binv_start.line
  ) & ~covered(
      dir_binv_start.state
  )) == '0);

  // ==========================================================================
  // Invariants that the directory proof adds to close its induction
  // ==========================================================================

  // No two ways of the row in D3 hold one line, uncorrectable ways aside
  logic row_twice;

  always_comb begin
    row_twice = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = way + 1; other < NUM_WAYS; other++) begin
        if ((row_d3.entries[way].fmt != FMT_INV) && (row_d3.entries[other].fmt != FMT_INV) &&
            (row_d3.entries[way].tag == row_d3.entries[other].tag) && !bad_ways_d3[way] &&
            !bad_ways_d3[other]) begin
          row_twice = 1'b1;
        end
      end
    end
  end

  a_row_unique :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_d3 |-> !row_twice);

  // No two busy slots pin one location
  logic pins_shared;

  always_comb begin
    pins_shared = 1'b0;
    for (int slot = 0; slot < NUM_BINV; slot++) begin
      for (int other = slot + 1; other < NUM_BINV; other++) begin
        if (binv_dir_pin[slot].valid && binv_dir_pin[other].valid &&
            (binv_dir_pin[slot].loc.in_vic == binv_dir_pin[other].loc.in_vic)) begin
          if (binv_dir_pin[slot].loc.in_vic ?
              (binv_dir_pin[slot].loc.index[VIC_W-1:0] ==
               binv_dir_pin[other].loc.index[VIC_W-1:0]) :
              ((binv_dir_pin[slot].loc.index[WAY_W-1:0] ==
                binv_dir_pin[other].loc.index[WAY_W-1:0]) &&
               (binv_dir_pin[slot].set == binv_dir_pin[other].set))) begin
            pins_shared = 1'b1;
          end
        end
      end
    end
  end

  a_pins_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !pins_shared);

  // The victim directory stays empty until the reset scrub is done
  logic entries_empty;

  always_comb begin
    entries_empty = 1'b1;
    for (int index = 0; index < NUM_VIC; index++) begin
      if (vic_entries[index].vstate != VIC_FREE) begin
        entries_empty = 1'b0;
      end
    end
  end

  a_scrub_entries_empty :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !dir_csr_scrub_done |-> entries_empty);

endmodule

bind mhn_dir mhn_dir_prop u_mhn_dir_prop (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_dir_req_valid   (trk_dir_req_valid),
    .trk_dir_req         (trk_dir_req),
    .dir_trk_req_ready   (dir_trk_req_ready),
    .dir_trk_rsp_valid   (dir_trk_rsp_valid),
    .dir_trk_rsp         (dir_trk_rsp),
    .dir_binv_start_valid(dir_binv_start_valid),
    .dir_binv_start      (dir_binv_start),
    .purge_accept        (purge_accept),
    .purge_core          (csr_dir_purge_core),
    .valid_d3            (valid_d3),
    .op_d3               (op_d3),
    .row_d3              (row_d3),
    .bad_ways_d3         (bad_ways_d3),
    .vic_entries         (u_vic.entry_q),
    .binv_dir_pin        (binv_dir_pin),
    .dir_csr_scrub_done  (dir_csr_scrub_done)
);
