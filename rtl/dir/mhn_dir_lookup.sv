// ============================================================================
// mhn_dir_lookup.sv : D2 checks, tag match and way choice
// ============================================================================

module mhn_dir_lookup
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_dir_pkg::*;
(
    input  dir_row_t                  row,
    input  line_t                     line,
    input  req_op_e                   opcode,
    input  node_id_t                  src_id,
    input  logic                      corrected,
    input  logic       [NUM_WAYS-1:0] bad_ways,
    input  logic       [NUM_WAYS-1:0] locked_ways,
    input  logic       [NUM_WAYS-1:0] retired_ways,
    input  logic       [NUM_WAYS-1:0] pinned_ways,
    input  binv_idx_t                 pin_slots         [NUM_WAYS],
    input  logic                      vic_hit,
    input  state_t                    vic_state,
    output dir_match_t                match,
    output logic                      error_found,
    output entry_t     [NUM_WAYS-1:0] corrected_entries,
    output logic       [NUM_WAYS-1:0] uncorrectable_ways
);

  // ==========================================================================
  // SECDED check of every entry
  // ==========================================================================

  logic [NUM_WAYS-1:0] repair_ways;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_check
    logic   [       ECC_W-1:0] syndrome;
    logic                      single_error;
    logic                      double_error;
    logic   [ENTRY_DATA_W-1:0] repaired_data;
    entry_t                    raw_entry;
    entry_t                    repaired_entry;
    logic                      raw_reserved;
    logic                      repaired_reserved;

    assign raw_entry = row.ways[way].entry;

    mhn_secded_dec #(
        .DATA_WIDTH (ENTRY_DATA_W),
        .CHECK_WIDTH(ECC_W)
    ) u_dec (
        .data          (raw_entry),
        .check         (row.ways[way].check),
        .syndrome      (syndrome),
        .single_error  (single_error),
        .double_error  (double_error),
        .corrected_data(repaired_data)
    );

    assign repaired_entry          = entry_t'(repaired_data);
    assign raw_reserved            = (raw_entry.fmt > FMT_COARSE);
    assign repaired_reserved       = (repaired_entry.fmt > FMT_COARSE);

    // The two spare formats count as uncorrectable
    assign repair_ways[way]        = (syndrome != '0) || raw_reserved;
    assign uncorrectable_ways[way] = double_error || repaired_reserved;
    assign corrected_entries[way]  = repaired_entry;

    logic unused_single_error;
    assign unused_single_error = single_error;
  end

  // The second pass runs on the corrected row, whose check bits are stale
  assign error_found = !corrected && (|repair_ways);

  // ==========================================================================
  // Tag match and hit-way select
  // ==========================================================================

  tag_t                tag;
  logic [NUM_WAYS-1:0] hit_ways;
  logic [NUM_WAYS-1:0] free_ways;
  logic [NUM_WAYS-1:0] excluded_ways;
  logic [   WAY_W-1:0] hit_way;

  assign tag           = line_tag(line);
  assign excluded_ways = retired_ways | bad_ways;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_match
    fmt_e format;

    assign format = row.ways[way].entry.fmt;
    assign hit_ways[way] = (row.ways[way].entry.tag == tag) && (format != FMT_INV) &&
        !excluded_ways[way];
    assign free_ways[way] = (format == FMT_INV) && !excluded_ways[way] && !locked_ways[way];
  end

  state_t way_prior;

  always_comb begin
    hit_way   = '0;
    way_prior = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      hit_way = hit_way | ({WAY_W{hit_ways[way]}} & WAY_W'(way));
      way_prior = way_prior | ({$bits(state_t) {hit_ways[way]}} &
                               {row.ways[way].entry.fmt, row.ways[way].entry.sharers});
    end
  end

  // A line is never in its set and in the victim directory at once
  assign match.hit   = |hit_ways;
  assign match.way   = hit_way;
  assign match.prior = match.hit ? way_prior : (vic_hit ? vic_state : '0);

  // Pinned hit and its slot
  binv_idx_t pin_slot;

  always_comb begin
    pin_slot = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      pin_slot = pin_slot | ({BINV_W{hit_ways[way]}} & pin_slots[way]);
    end
  end

  assign match.pin_slot = pin_slot;
  assign match.pinned   = |(hit_ways & pinned_ways);

  // ==========================================================================
  // Lowest free way
  // ==========================================================================

  logic             free_valid;
  logic [WAY_W-1:0] free_way;

  always_comb begin
    free_valid = |free_ways;
    free_way   = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (free_ways[way]) begin
        free_way = WAY_W'(way);
      end
    end
  end

  assign match.free_valid = free_valid;
  assign match.free_way   = free_way;

  // ==========================================================================
  // PLRU eligible way
  // ==========================================================================

  logic [NUM_WAYS-1:0] eligible_ways;
  logic [  PLRU_W-1:0] unused_plru_next;

  assign eligible_ways = ~(excluded_ways | locked_ways | pinned_ways);

  mhn_plru_tree #(
      .N(NUM_WAYS)
  ) u_plru (
      .plru_state  (row.plru),
      .eligible    (eligible_ways),
      .victim_valid(match.evict_valid),
      .victim_way  (match.evict_way),
      .touch_enable(1'b0),
      .touch_way   ('0),
      .plru_next   (unused_plru_next)
  );

  // ==========================================================================
  // Miss allocation
  // ==========================================================================

  // Deciding here whether a miss allocates keeps the flow table off the
  // row-select path of D3
  flow_t miss_flow;

  assign miss_flow            = flow_decode(opcode, state_t'{fmt: FMT_INV, sharers: '0}, src_id);
  assign match.miss_allocates = (miss_flow.next.fmt != FMT_INV);

  logic unused_miss_flow;
  assign unused_miss_flow = ^{miss_flow.snp_op, miss_flow.snp_tgt, miss_flow.snp_owner_data,
                              miss_flow.mem_read, miss_flow.grant, miss_flow.first_rsp,
                              miss_flow.wait_comp_ack, miss_flow.data_from_req,
                              miss_flow.mem_write, miss_flow.next.sharers};

endmodule
