// ============================================================================
// mhn_trk_perf.sv : Tracker phase and occupancy monitor
// ============================================================================

module mhn_trk_perf
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_trk_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input req_trk_alloc_t               req_trk_alloc,
    input trk_phase_e                   entry_phase      [NUM_TRK],
    input logic           [NUM_TRK-1:0] entry_expects_ack,
    input logic           [NUM_TRK-1:0] entry_release,
    input logic           [NUM_TRK-1:0] dir_rsp_here,
    input logic                         trk_dir_req_valid,
    input trk_dir_req_t                 trk_dir_req,
    input logic                         dir_trk_req_ready,
    input logic                         trk_dir_kill,
    input logic                         dir_trk_rsp_valid,
    input dir_trk_rsp_t                 dir_trk_rsp,
    input logic           [NUM_TRK-1:0] snp_done_here,
    input logic           [NUM_TRK-1:0] ar_accepted,
    input logic                         fast_ar_accepted,
    input logic           [NUM_TRK-1:0] dat_evt_here,
    input dat_trk_evt_t                 dat_trk_evt,
    input logic                         handover_valid,
    input logic           [NUM_TRK-1:0] comp_ack_here,
    input logic           [    ACK_W:0] ack_active,
    input logic                         rsp_out_valid,
    input logic                         rsp_out_ready,
    input rsp_flit_t                    rsp_out_flit,

    // Slice ports, read from the enclosing top level
    input logic                     axi_r_valid,
    input logic                     axi_r_ready,
    input logic      [AXI_ID_W-1:0] axi_r_id,
    input logic                     dat_out_valid,
    input logic                     dat_out_ready,
    input dat_flit_t                dat_out_flit
);

  // ==========================================================================
  // Phases
  // ==========================================================================

  typedef enum int {
    PERF_CHAINED,
    PERF_PORT,
    PERF_PARKED,
    PERF_LOOKUP,
    PERF_SNOOP,
    PERF_MEMORY,
    PERF_DATA_OUT,
    PERF_COMP_ACK,
    PERF_OTHER,
    PERF_COUNT
  } perf_phase_e;

  localparam string PhaseName[PERF_COUNT] = '{
      "chained behind the line",
      "waiting for the directory port",
      "parked",
      "lookup",
      "snoop",
      "memory",
      "data out",
      "CompAck",
      "other (write data, write, buffer line)"
  };

  // Progress seen from the ports, per tracker
  logic            [ NUM_TRK-1:0] snoop_q;
  logic            [ NUM_TRK-1:0] memory_q;
  logic            [ NUM_TRK-1:0] data_out_q;
  logic            [ NUM_TRK-1:0] responded_q;

  longint unsigned                phase_cycles        [PERF_COUNT];
  int                             phase_now           [PERF_COUNT];
  int                             phase_at_high       [PERF_COUNT];
  longint unsigned                cycles;
  longint unsigned                requests;
  int                             tracker_high;
  int                             table_high;
  longint unsigned                table_cycles;
  longint unsigned                handovers;
  longint unsigned                tracker_acks;
  int                             busy_now;

  // Steady state: from 2,000 cycles after the first allocation to the last
  localparam int SteadyWarmup = 2000;
  bit                             seen_alloc;
  longint unsigned                first_alloc_cycle;
  longint unsigned                busy_sum;
  longint unsigned                port_sum;
  longint unsigned                steady_start        [         3];
  longint unsigned                steady_end          [         3];
  longint unsigned                steady_start_port;
  longint unsigned                steady_end_port;

  // Directory port use
  longint unsigned                port_new;
  longint unsigned                port_replay;
  longint unsigned                port_clear;
  longint unsigned                port_killed;
  longint unsigned                port_held;
  longint unsigned                port_idle;
  longint unsigned                port_lost_valid;
  longint unsigned                port_lost_ready;
  logic                           port_accepted_last;

  // Replays that a wake event sent after PARK without a slot, per client,
  // and those answered PARK again, which spent the port for nothing
  logic            [NUM_LOCK-1:0] after_park;
  logic            [NUM_LOCK-1:0] replay_out;
  longint unsigned                wake_replays;
  longint unsigned                wake_replays_parked;
  longint unsigned                port_accepts;
  int                             request_client;
  int                             answer_client;
  longint unsigned                result_count        [         8];

  function automatic perf_phase_e classify(int index);
    unique case (entry_phase[index])
      PH_CHAINED:                                       return PERF_CHAINED;
      PH_LOOKUP_NEW, PH_LOOKUP_WOKEN, PH_LOOKUP_REPLAY: return PERF_PORT;
      PH_PARK_OWNER, PH_PARK_RETRY, PH_WAIT_SLOT:       return PERF_PARKED;
      PH_DIR:                                           return PERF_LOOKUP;
      default: begin
        if (snoop_q[index]) return PERF_SNOOP;
        if (memory_q[index]) return PERF_MEMORY;
        if (data_out_q[index]) return PERF_DATA_OUT;
        if (entry_expects_ack[index] && responded_q[index]) return PERF_COMP_ACK;
        return PERF_OTHER;
      end
    endcase
  endfunction

  // ==========================================================================
  // Progress
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_q     <= '0;
      memory_q    <= '0;
      data_out_q  <= '0;
      responded_q <= '0;
    end else begin
      for (int index = 0; index < NUM_TRK; index++) begin
        logic r_beat;
        logic last_out;
        logic comp_out;
        r_beat = axi_r_valid && axi_r_ready && (axi_r_id == AXI_ID_W'(index));
        last_out = dat_out_valid && dat_out_ready && (dat_out_flit.opcode == DAT_COMP_DATA) &&
            (dat_out_flit.dbid == dbid_t'(index)) && dat_out_flit.data_id;
        comp_out = rsp_out_valid && rsp_out_ready && (rsp_out_flit.opcode == RSP_COMP) &&
            (rsp_out_flit.dbid == dbid_t'(index));

        if (dir_rsp_here[index] && (dir_trk_rsp.result == DIR_RES_DONE)) begin
          snoop_q[index]     <= (dir_trk_rsp.flow.snp_tgt != TGT_NONE);
          memory_q[index]    <= fast_ar_accepted;
          data_out_q[index]  <= 1'b0;
          responded_q[index] <= 1'b0;
        end
        if (snp_done_here[index]) snoop_q[index] <= 1'b0;
        if (ar_accepted[index]) memory_q[index] <= 1'b1;
        if (r_beat && memory_q[index]) begin
          memory_q[index]   <= 1'b0;
          data_out_q[index] <= 1'b1;
        end
        if (dat_evt_here[index] && (dat_trk_evt.kind == DEV_SNOOP_DATA)) begin
          data_out_q[index] <= 1'b1;
        end
        if (last_out || comp_out) begin
          data_out_q[index]  <= 1'b0;
          responded_q[index] <= 1'b1;
        end
        if (entry_release[index]) begin
          snoop_q[index]     <= 1'b0;
          memory_q[index]    <= 1'b0;
          data_out_q[index]  <= 1'b0;
          responded_q[index] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  initial begin
    foreach (phase_cycles[phase]) begin
      phase_cycles[phase]  = 0;
      phase_at_high[phase] = 0;
    end
    cycles              = 0;
    requests            = 0;
    tracker_high        = 0;
    table_high          = 0;
    table_cycles        = 0;
    handovers           = 0;
    tracker_acks        = 0;
    port_new            = 0;
    port_replay         = 0;
    port_clear          = 0;
    port_killed         = 0;
    port_held           = 0;
    port_idle           = 0;
    port_lost_valid     = 0;
    port_lost_ready     = 0;
    port_accepted_last  = 1'b0;
    after_park          = '0;
    replay_out          = '0;
    wake_replays        = 0;
    wake_replays_parked = 0;
    port_accepts        = 0;
    seen_alloc          = 1'b0;
    first_alloc_cycle   = 0;
    busy_sum            = 0;
    port_sum            = 0;
    steady_start        = '{0, 0, 0};
    steady_end          = '{0, 0, 0};
    steady_start_port   = 0;
    steady_end_port     = 0;
    foreach (result_count[result]) result_count[result] = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles++;
      if (req_trk_alloc.valid) requests++;
      if (handover_valid) handovers++;
      tracker_acks += $countones(comp_ack_here);
      if (trk_dir_req_valid && dir_trk_req_ready) begin
        if (trk_dir_req.op != DIR_OP_LOOKUP) port_clear++;
        else if (!trk_dir_req.client_ack && entry_phase[trk_dir_req.trk] == PH_LOOKUP_REPLAY) begin
          port_replay++;
        end
        else port_new++;
      end
      request_client = trk_dir_req.client_ack ? (NUM_TRK + int'(trk_dir_req.trk[ACK_W-1:0])) :
          int'(trk_dir_req.trk);
      answer_client = dir_trk_rsp.client_ack ? (NUM_TRK + int'(dir_trk_rsp.trk[ACK_W-1:0])) :
          int'(dir_trk_rsp.trk);
      if (dir_trk_rsp_valid && (dir_trk_rsp.result != DIR_RES_CLEARED || dir_trk_rsp.owner_valid))
      begin
        if (replay_out[answer_client] && (dir_trk_rsp.result == DIR_RES_PARK) &&
            !dir_trk_rsp.binv_owner) begin
          wake_replays_parked++;
        end
        replay_out[answer_client] = 1'b0;
        after_park[answer_client] = (dir_trk_rsp.result == DIR_RES_PARK) && !dir_trk_rsp.binv_owner;
      end
      if (trk_dir_req_valid && dir_trk_req_ready) begin
        port_accepts++;
        if (trk_dir_req.op != DIR_OP_CLEAR && after_park[request_client]) begin
          wake_replays++;
          replay_out[request_client] = 1'b1;
          after_park[request_client] = 1'b0;
        end
      end
      if (trk_dir_req_valid && !dir_trk_req_ready) port_held++;
      if (!trk_dir_req_valid) port_idle++;
      if (trk_dir_kill) port_killed++;
      if (dir_trk_rsp_valid) result_count[int'(dir_trk_rsp.result)]++;
      table_cycles += ack_active;
      if (int'(ack_active) > table_high) table_high = int'(ack_active);
      busy_now = 0;
      foreach (phase_now[phase]) phase_now[phase] = 0;
      for (int index = 0; index < NUM_TRK; index++) begin
        if (entry_phase[index] != PH_IDLE) begin
          busy_now++;
          phase_now[classify(index)]++;
        end
      end
      foreach (phase_now[phase]) phase_cycles[phase] += phase_now[phase];

      // Cycle, busy and port-wait sums at the window edges, with requests
      busy_sum += busy_now;
      port_sum += phase_now[PERF_PORT];
      if (req_trk_alloc.valid && !seen_alloc) begin
        seen_alloc        = 1'b1;
        first_alloc_cycle = cycles;
      end
      if (seen_alloc && cycles == first_alloc_cycle + SteadyWarmup) begin
        steady_start = '{cycles, busy_sum, requests};
        steady_start_port = port_sum;
      end
      if (req_trk_alloc.valid && seen_alloc && cycles > first_alloc_cycle + SteadyWarmup) begin
        steady_end      = '{cycles, busy_sum, requests};
        steady_end_port = port_sum;
      end

      // A cycle after a free one, with a tracker waiting, that the port did not use
      if (!port_accepted_last && (phase_now[PERF_PORT] != 0)) begin
        if (!trk_dir_req_valid) port_lost_valid++;
        else if (!dir_trk_req_ready) port_lost_ready++;
      end
      port_accepted_last = trk_dir_req_valid && dir_trk_req_ready;

      // The phase mix of the first cycle at the high-water mark shows what the tail is made of
      if (busy_now > tracker_high) begin
        tracker_high  = busy_now;
        phase_at_high = phase_now;
      end
    end
  end

  // ==========================================================================
  // Report at the end of a throughput test
  // ==========================================================================

  function automatic string pad(string text, int width);
    string padded;
    padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  final begin
    string           test_name;
    longint unsigned busy_total;
    real             per_request;
    real             share;
    $display(
        "[perf] %m: %0d directory operations, %0d sent again by a wake event after PARK, %0d of them parked again (%0.2f%% of operations)",
        port_accepts, wake_replays, wake_replays_parked,
        (port_accepts == 0) ? 0.0 : 100.0 * real'(wake_replays_parked) / real'(port_accepts));
    if ($value$plusargs("test=%s", test_name) && test_name.substr(0, 9) == "throughput") begin
      busy_total = 0;
      foreach (phase_cycles[phase]) busy_total += phase_cycles[phase];
      $display("[perf] %m: %0d cycles, %0d requests, tracker high-water %0d, mean busy %0.1f",
               cycles, requests, tracker_high,
               (cycles == 0) ? 0.0 : real'(busy_total) / real'(cycles));
      $display(
          "[perf] CompAck table: high-water %0d, mean busy %0.1f, %0d hand-overs, %0d CompAcks to trackers",
          table_high, (cycles == 0) ? 0.0 : real'(table_cycles) / real'(cycles), handovers,
          tracker_acks);
      $display(
          "[perf] directory port: %0d lookups (%0d killed), %0d replays, %0d clears; a request waits in %0.1f%% of cycles, none in %0.1f%%",
          port_new, port_killed, port_replay, port_clear,
          (cycles == 0) ? 0.0 : 100.0 * real'(port_held) / real'(cycles),
          (cycles == 0) ? 0.0 : 100.0 * real'(port_idle) / real'(cycles));
      $display(
          "[perf] directory port unused with a tracker waiting, outside the cycle after an accept: %0d cycles with no request, %0d not ready",
          port_lost_valid, port_lost_ready);
      $display("[perf] directory results: %0d DONE, %0d PARK, %0d WAIT, %0d CLEARED, %0d REPLAY",
               result_count[DIR_RES_DONE], result_count[DIR_RES_PARK], result_count[DIR_RES_WAIT],
               result_count[DIR_RES_CLEARED], result_count[DIR_RES_REPLAY]);
      $display(
          "[perf] summary: TRK_HWM %0d, mean busy trackers %0.2f, mean port wait %0.2f cycles per request, %0.2f per port access",
          tracker_high, (cycles == 0) ? 0.0 : real'(busy_total) / real'(cycles),
          (requests == 0) ? 0.0 : real'(phase_cycles[PERF_PORT]) / real'(requests),
          (port_new + port_replay == 0) ? 0.0 :
          real'(phase_cycles[PERF_PORT]) / real'(port_new + port_replay));
      if (steady_end[0] > steady_start[0] && steady_start[0] != 0) begin
        $display(
            "[perf] steady state over %0d cycles: mean busy trackers %0.2f, mean port wait %0.2f cycles per request",
            steady_end[0] - steady_start[0],
            real'(steady_end[1] - steady_start[1]) / real'(steady_end[0] - steady_start[0]),
            real'(steady_end_port - steady_start_port) / real'(steady_end[2] - steady_start[2]));
      end else begin
        $error("[perf] the run has no steady-state window");
      end
      $display("[perf]   %s cycles/request   share    at high-water", pad("phase", 40));
      for (int phase = 0; phase < PERF_COUNT; phase++) begin
        per_request = (requests == 0) ? 0.0 : real'(phase_cycles[phase]) / real'(requests);
        share = (busy_total == 0) ? 0.0 : 100.0 * real'(phase_cycles[phase]) / real'(busy_total);
        $display("[perf]   %s %s %s %0d", pad(PhaseName[phase], 40), pad($sformatf("%0.1f",
                                                                                   per_request), 16
                 ), pad($sformatf("%0.1f%%", share), 8), phase_at_high[phase]);
      end
    end
  end

endmodule

bind mhn_trk mhn_trk_perf u_mhn_trk_perf (
    .*,
    .axi_r_valid  (mhn_top.m_axi_rvalid),
    .axi_r_ready  (mhn_top.m_axi_rready),
    .axi_r_id     (mhn_top.m_axi_rid),
    .dat_out_valid(mhn_top.dat_out_valid),
    .dat_out_ready(mhn_top.dat_out_ready),
    .dat_out_flit (mhn_top.dat_out_flit)
);
