// ============================================================================
// mhn_plru_tree.sv : Tree pseudo-LRU with eligibility mask
// ============================================================================

module mhn_plru_tree #(
    parameter int N          = 16,
    parameter int WAY_WIDTH  = $clog2(N),
    parameter int NODE_COUNT = N - 1
) (
    input  logic [NODE_COUNT-1:0] plru_state,
    input  logic [         N-1:0] eligible,
    output logic                  victim_valid,
    output logic [ WAY_WIDTH-1:0] victim_way,
    input  logic                  touch_enable,
    input  logic [ WAY_WIDTH-1:0] touch_way,
    output logic [NODE_COUNT-1:0] plru_next
);

  localparam int Levels = WAY_WIDTH;

  if (N < 2 || (N & (N - 1)) != 0) begin : gen_bad_size
    $error("mhn_plru_tree: N %0d is not a power of two", N);
  end

  // Tree bits are in heap order: node 0 is the root and node k has the
  // children 2k+1 and 2k+2. A node bit of 1 points the victim walk at the
  // upper half of its subtree.

  // Eligible ways below every node, leaves after the inner nodes
  logic [2*N-2:0] subtree_eligible;

  assign subtree_eligible[2*N-2:N-1] = eligible;

  for (genvar node = 0; node < NODE_COUNT; node++) begin : gen_node
    assign subtree_eligible[node] = subtree_eligible[2*node+1] | subtree_eligible[2*node+2];
  end

  assign victim_valid = subtree_eligible[0];

  // Victim walk, one node per level
  always_comb begin
    int   node;
    logic go_upper;

    node       = 0;
    victim_way = '0;
    for (int level = 0; level < Levels; level++) begin
      go_upper = plru_state[node];
      if (go_upper && !subtree_eligible[2*node+2]) begin
        go_upper = 1'b0;
      end else if (!go_upper && !subtree_eligible[2*node+1]) begin
        go_upper = 1'b1;
      end
      victim_way[Levels-1-level] = go_upper;
      node = 2 * node + 1 + int'(go_upper);
    end
  end

  // Touch points every node on the path away from the way
  always_comb begin
    int node;

    plru_next = plru_state;
    node      = 0;
    if (touch_enable) begin
      for (int level = 0; level < Levels; level++) begin
        plru_next[node] = !touch_way[Levels-1-level];
        node = 2 * node + 1 + int'(touch_way[Levels-1-level]);
      end
    end
  end

endmodule
