// ============================================================================
// mhn_trk_alloc_own.sv : Proof harness of tracker allocation
// ============================================================================

module mhn_trk_alloc_own
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
(
    input logic clk,

    // Free inputs, new in every cycle
    input slice_idx_t                 strap_slice_idx,
    input node_id_t                   strap_node_id,
    input logic                       req_in_valid,
    input req_flit_t                  req_in_flit,
    input logic                       csr_req_open,
    input logic       [NUM_CORES-1:0] csr_offline_mask,
    input logic                       trk_req_rsp_ready,
    input logic       [  NUM_TRK-1:0] finish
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
  // Unit under proof and abstract trackers
  // ==========================================================================

  // A tracker is busy from the cycle after its allocation until it finishes,
  // at any later cycle, and shows free at every other time
  logic           [NUM_TRK-1:0] busy_q;
  logic           [NUM_TRK-1:0] trk_req_free;
  logic                         req_in_ready;
  req_trk_alloc_t               alloc;
  logic                         rsp_valid;
  req_rsp_t                     rsp;
  logic                         unused_accept;
  logic                         unused_retry;
  logic                         unused_err_valid;
  req_err_log_t                 unused_err;

  assign trk_req_free = ~busy_q;

  mhn_req_in u_req_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .strap_slice_idx  (strap_slice_idx),
      .strap_node_id    (strap_node_id),
      .req_in_valid     (req_in_valid),
      .req_in_ready     (req_in_ready),
      .req_in_flit      (req_in_flit),
      .csr_req_open     (csr_req_open),
      .csr_offline_mask (csr_offline_mask),
      .trk_req_free     (trk_req_free),
      .req_trk_alloc    (alloc),
      .req_trk_rsp_valid(rsp_valid),
      .req_trk_rsp      (rsp),
      .trk_req_rsp_ready(trk_req_rsp_ready),
      .req_csr_accept   (unused_accept),
      .req_csr_retry    (unused_retry),
      .req_csr_err_valid(unused_err_valid),
      .req_csr_err      (unused_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~finish) | ((alloc.valid ? (NUM_TRK'(1) << alloc.trk) : '0));
    end
  end

  // Requests come from three cores and one I/O node, so that the proof need
  // not follow the credits of all 72 requesters. Any source outside the set
  // is refused at the field checks and takes no tracker.
  localparam int NumSources = 4;
  localparam node_id_t Sources[NumSources] = '{7'd0, 7'd1, 7'd2, 7'(NUM_CORES)};

  logic [2**NODE_W-1:0] in_sources;

  always_comb begin
    in_sources = '0;
    for (int source = 0; source < NumSources; source++) begin
      in_sources[Sources[source]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n && req_in_valid) begin
      assume (in_sources[req_in_flit.src_id]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [TRK_W:0] free_now;

  always_comb begin
    free_now = '0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      free_now = free_now + (TRK_W + 1)'(trk_req_free[trk]);
    end
  end

  // An allocation names a free tracker, so no tracker has two owners. The
  // intake never counts more trackers free than there are, and counts a
  // finished tracker from the next cycle, so none is lost to it.
  // Strengthening: every reservation is a credit held by a requester, and the
  // reservations never exceed the trackers that the intake counts free
  logic [15:0] granted_sum;

  always_comb begin
    granted_sum = '0;
    for (int index = 0; index < NUM_REQ; index++) begin
      granted_sum = granted_sum + 16'(u_req_in.granted_count[index]);
    end
  end

  logic others_clear;

  always_comb begin
    others_clear = 1'b1;
    for (int index = 0; index < NUM_REQ; index++) begin
      if (!in_sources[index] && ((u_req_in.granted_count[index] != '0) ||
                                 (u_req_in.owed_count[index] != '0))) begin
        others_clear = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_others_clear : assert (others_clear);
      a_intake_source : assert (!u_req_in.intake_valid || in_sources[u_req_in.intake_flit.src_id]);
      a_reserved_sum : assert (16'(u_req_in.reserved_count) == granted_sum);
      a_reserved_free : assert (u_req_in.reserved_count <= u_req_in.free_estimate);
      a_alloc_free : assert (!alloc.valid || trk_req_free[alloc.trk]);
      a_estimate_low : assert (u_req_in.free_estimate <= free_now);
    end
  end

  logic [TRK_W:0] free_past;
  logic           alloc_past;
  logic           past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      free_past  <= '0;
      alloc_past <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      free_past  <= free_now;
      alloc_past <= alloc.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      a_estimate_exact : assert (u_req_in.free_estimate == free_past - (TRK_W + 1)'(alloc_past));
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_all_busy : cover (busy_q == '1);
      c_alloc_after_full : cover (alloc.valid && (free_now == (TRK_W + 1)'(1)));
    end
  end

endmodule
