// ============================================================================
// mhn_dir_update.sv : D3 decision, new entry and PLRU update
// ============================================================================

module mhn_dir_update
  import mhn_pkg::*;
  import mhn_dir_pkg::*;
(
    input  dir_stage_op_t op,
    input  dir_match_t    match,
    input  dir_data_row_t row,
    input  logic          corrected,
    output dir_trk_rsp_t  rsp,
    output logic          row_write,
    output dir_data_row_t new_row
);

  // ==========================================================================
  // Flow
  // ==========================================================================

  state_t prior;
  flow_t  flow;
  logic   new_valid;

  assign prior     = match.hit ? match.prior : state_t'{fmt: FMT_INV, sharers: '0};
  assign flow      = flow_decode(op.opcode, prior, op.src_id);
  assign new_valid = (flow.next.fmt != FMT_INV);

  // A way that the flow leaves invalid keeps its tag, because every invalid
  // state of the flow table has empty sharers and nothing matches on an
  // invalid entry. This keeps the new-state decode off the row data select.
  entry_t new_entry;

  assign new_entry.tag     = line_tag(op.line);
  assign new_entry.fmt     = flow.next.fmt;
  assign new_entry.sharers = flow.next.sharers;

  // ==========================================================================
  // New row
  // ==========================================================================

  logic [PLRU_W-1:0] plru_next;
  logic              unused_victim_valid;
  logic [ WAY_W-1:0] unused_victim_way;

  mhn_plru_tree #(
      .N(NUM_WAYS)
  ) u_plru (
      .plru_state  (row.plru),
      .eligible    ('1),
      .victim_valid(unused_victim_valid),
      .victim_way  (unused_victim_way),
      .touch_enable(match.entry_write),
      .touch_way   (match.way),
      .plru_next   (plru_next)
  );

  always_comb begin
    new_row      = row;
    new_row.plru = plru_next;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (match.entry_write && (match.way == WAY_W'(way))) begin
        new_row.entries[way] = new_entry;
      end
    end
  end

  // A parked miss writes only a row that the second pass corrected
  assign row_write = !match.park || corrected;

  // ==========================================================================
  // Response
  // ==========================================================================

  always_comb begin
    rsp            = '0;
    rsp.trk        = op.trk;
    rsp.result     = match.park ? DIR_RES_PARK : DIR_RES_DONE;
    rsp.hit        = match.hit;
    rsp.loc.valid  = new_valid && !match.park;
    rsp.loc.in_vic = 1'b0;
    rsp.loc.index  = $bits(rsp.loc.index)'(match.way);
    rsp.prior      = prior;
    rsp.flow       = flow;
  end

endmodule
