// ============================================================================
// mhn_dat_chk.sv : Assertions bound to mhn_dat
// ============================================================================

module mhn_dat_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int NumLines    = NUM_DATBUF,
    parameter int NumKinds    = 3,
    parameter int SendCountW  = 2,
    parameter int WriteCountW = $clog2(NUM_DATBUF + 1),
    parameter int SlotW       = DATBUF_W + 1,
    parameter int NumSlots    = NUM_DATBUF * 2,
    parameter int AmoLimit    = 256
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          dat_in_ready,
    input logic                                          dat_out_valid,
    input logic                                          dat_out_ready,
    input dat_flit_t                                     dat_out_flit,
    input logic                                          m_axi_rvalid,
    input logic                                          m_axi_rready,
    input logic                                          m_axi_wvalid,
    input logic                                          m_axi_wready,
    input logic          [ AXI_DATA_W-1:0]               m_axi_wdata,
    input logic          [ AXI_STRB_W-1:0]               m_axi_wstrb,
    input logic                                          m_axi_wlast,
    input logic                                          trk_dat_alloc_valid,
    input agent_t                                        trk_dat_alloc_agent,
    input buf_kind_t                                     trk_dat_alloc_kind,
    input logic                                          dat_trk_alloc_ready,
    input logic          [   DATBUF_W-1:0]               dat_trk_alloc_line,
    input logic                                          trk_dat_send_valid,
    input trk_dat_send_t                                 trk_dat_send,
    input logic                                          dat_trk_send_ready,
    input logic                                          trk_dat_free_valid,
    input logic          [   DATBUF_W-1:0]               trk_dat_free_line,
    input logic                                          dat_trk_evt_valid,
    input logic                                          dat_csr_unexp_valid,
    input logic                                          axi_dat_wq_valid,
    input logic          [   DATBUF_W-1:0]               axi_dat_wq_line,
    input logic          [   NumLines-1:0]               line_owned,
    input agent_t                                        line_owner            [NumLines],
    input logic          [ SendCountW-1:0]               line_sends            [NumLines],
    input logic          [WriteCountW-1:0]               line_writes           [NumLines],
    input logic          [   NumLines-1:0][NumKinds-1:0] line_event,
    input logic                                          wq_push_ready,
    input logic          [WriteCountW-1:0]               wq_count,
    input logic                                          in_complete,
    input logic          [   DATBUF_W-1:0]               in_line,
    input logic          [            1:0]               in_kind,
    input logic                                          r_to_buffer,
    input logic                                          r_to_out,
    input logic                                          r_complete,
    input logic          [   DATBUF_W-1:0]               r_line,
    input logic                                          out_fire,
    input logic                                          out_sel_r,
    input logic                                          send_valid,
    input logic                                          trk_dat_amo_valid,
    input trk_dat_amo_t                                  trk_dat_amo,
    input logic                                          dat_trk_amo_ready,
    input logic                                          dat_trk_amo_done_valid,
    input trk_idx_t                                      dat_trk_amo_done_trk,
    input logic                                          amo_take,
    input logic                                          amo_write_valid,
    input logic                                          amo_write_ready,
    input buf_kind_t     [   NumLines-1:0]               line_kind,
    input logic                                          in_accept,
    input logic                                          r_head_buffer,
    input logic                                          w_read_grant,
    input logic                                          send_read_grant,
    input logic                                          amo_read_grant,
    input logic                                          store_write_valid,
    input logic          [      SlotW-1:0]               store_write_slot,
    input logic          [       BE_W-1:0]               store_write_be,
    input logic          [     DATA_W-1:0]               store_write_data,
    input logic                                          store_read_valid,
    input logic          [      SlotW-1:0]               store_read_slot,
    input logic          [     DATA_W-1:0]               read_data,
    input logic          [   NumSlots-1:0]               slot_full,
    input logic          [   NumSlots-1:0][    BE_W-1:0] slot_written
);

  localparam int KindMemory = 2;
  localparam int SendSlots = 3;

  logic [NumLines-1:0] line_free;
  int                  write_total;
  int                  send_total;

  always_comb begin
    write_total = 0;
    send_total  = 0;
    for (int line = 0; line < NumLines; line++) begin
      line_free[line] = !line_owned[line] && (line_sends[line] == '0) &&
          (line_writes[line] == '0) && !(|line_event[line]);
      write_total += int'(line_writes[line]);
      send_total += int'(line_sends[line]);
    end
  end

  // Readies in and after reset
  a_in_ready_low_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !dat_in_ready);
  a_in_ready_high :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(rst_n) |-> dat_in_ready);
  a_rready_low_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$past(rst_n) |-> !m_axi_rready);

  // Output channels hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_out_valid && !dat_out_ready |=> dat_out_valid && $stable(
      dat_out_flit
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Reservation offers a free line only
  a_alloc_offer_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_trk_alloc_ready |-> line_free[dat_trk_alloc_line]);
  a_alloc_ready_any_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> dat_trk_alloc_ready == (|line_free));

  // Lines used by the trackers are owned
  a_free_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_free_valid |-> line_owned[trk_dat_free_line]);
  a_send_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_send_valid |-> line_owned[trk_dat_send.line]);
  a_write_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      axi_dat_wq_valid |-> line_owned[axi_dat_wq_line]);
  a_free_not_alloc :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_alloc_valid && dat_trk_alloc_ready && trk_dat_free_valid |->
      trk_dat_free_line != dat_trk_alloc_line);

  // Memory data lands in an owned line that is not being read out
  a_r_buffer_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) r_to_buffer |-> line_owned[r_line]);
  a_r_buffer_still :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_to_buffer |-> line_sends[r_line] == '0 && line_writes[r_line] == '0);

  // W queue never overflows and matches the per-line counts. A line leaves
  // the queue when its last beat is read and its count when that beat leaves.
  a_wq_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) axi_dat_wq_valid |-> wq_push_ready);
  a_wq_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      int'(wq_count) + int'(m_axi_wvalid && m_axi_wlast) == write_total);

  // Send counts stay within the send queue and the output register
  a_sends_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) send_total <= SendSlots);

  // A completed message never lands on an event still pending
  a_in_event_not_pending :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_complete |-> !line_event[in_line][in_kind]);
  a_r_event_not_pending :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_complete |-> !line_event[r_line][KindMemory]);

  // A beat waiting for DAT out leaves room for one more, then closes AXI R
  a_r_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_to_out && !(out_fire && out_sel_r) && m_axi_rvalid && m_axi_rready |=> !m_axi_rready);

  // R beats and buffer sends alternate for DAT out when both wait
  a_out_fair :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_fire && out_sel_r && send_valid |=> !(out_fire && out_sel_r && send_valid));

  // A beat for a buffer line waits only for a DAT in write, and one more beat
  // behind it closes AXI R
  a_r_buffer_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_head_buffer && !r_to_buffer |-> in_accept);
  a_r_buffer_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      r_head_buffer && !r_to_buffer && m_axi_rvalid && m_axi_rready |=> !m_axi_rready);

  // Back-invalidation slots only take snoop data and write it to memory
  a_slot_no_send :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_send_valid |-> !agent_is_binv(
      line_owner[trk_dat_send.line]
  ));
  a_slot_no_memory_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) r_to_buffer |-> !agent_is_binv(
      line_owner[r_line]
  ));

  // An atomic runs on two owned lines of its tracker. The operand line takes
  // write data alone and the old line no write data.
  a_amo_lines :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid |->
      line_owned[trk_dat_amo.old_line] && line_owned[trk_dat_amo.operand_line] &&
      line_kind[trk_dat_amo.operand_line].write && !line_kind[trk_dat_amo.operand_line].snoop &&
      !line_kind[trk_dat_amo.old_line].write &&
      line_owner[trk_dat_amo.old_line] == agent_of_trk(
      trk_dat_amo.trk
  ) && line_owner[trk_dat_amo.operand_line] == agent_of_trk(
      trk_dat_amo.trk
  ));
  a_amo_lines_still :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid |->
      line_sends[trk_dat_amo.old_line] == '0 && line_writes[trk_dat_amo.old_line] == '0 &&
      line_sends[trk_dat_amo.operand_line] == '0 &&
      line_writes[trk_dat_amo.operand_line] == '0);

  // The old value is copied from the old window, which equals the windowed
  // old result only for a legal, naturally aligned operation
  a_amo_run_aligned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid |-> (trk_dat_amo.offset & beat_ofs_t'((1 << trk_dat_amo.size) - 1)) == '0);
  a_amo_run_size :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_amo_valid |-> trk_dat_amo.size <= amo_size_t'(4) &&
      (trk_dat_amo.size != amo_size_t'(4) || trk_dat_amo.opcode == REQ_ATOMIC_COMPARE));

  // Slots reserve lines for snoop data alone
  a_slot_snoop_only :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      trk_dat_alloc_valid && dat_trk_alloc_ready && agent_is_binv(
      trk_dat_alloc_agent
  ) |-> !trk_dat_alloc_kind.write && trk_dat_alloc_kind.snoop);

  // DAT in data lands only in a line reserved for its kind
  a_in_kind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_accept |-> (in_kind[0] ? line_kind[in_line].snoop : line_kind[in_line].write));

  // ==========================================================================
  // Line store
  // ==========================================================================

  // One write and one read per cycle at the array
  a_one_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(
      {in_accept, r_to_buffer, amo_write_valid && amo_write_ready}
  ));
  a_write_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      store_write_valid == (in_accept || r_to_buffer || amo_write_valid));
  a_one_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(
      {w_read_grant, send_read_grant, amo_read_grant}
  ));
  a_read_source :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      store_read_valid == (w_read_grant || send_read_grant || amo_read_grant));

  // A beat is never read in the cycle of a write to it, because the read
  // would miss the bytes of that write
  a_read_not_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      store_read_valid && store_write_valid |-> store_read_slot != store_write_slot);

  // Shadow copy of the array, written by every write the buffer makes
  logic [DATA_W-1:0] shadow        [NumSlots];
  logic              compare_q;
  logic [DATA_W-1:0] expect_data_q;
  logic [DATA_W-1:0] expect_mask_q;
  logic [  BE_W-1:0] read_valid_be;

  always_ff @(posedge clk) begin
    if (store_write_valid) begin
      for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
        if (store_write_be[byte_index]) begin
          shadow[store_write_slot][byte_index*8+:8] <= store_write_data[byte_index*8+:8];
        end
      end
    end
  end

  // Bytes that the valid bits show at the read
  assign read_valid_be = slot_full[store_read_slot] ? '1 : slot_written[store_read_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_q <= 1'b0;
    end else begin
      compare_q <= store_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read_valid) begin
      expect_data_q <= shadow[store_read_slot];
      for (int byte_index = 0; byte_index < BE_W; byte_index++) begin
        expect_mask_q[byte_index*8+:8] <= {8{read_valid_be[byte_index]}};
      end
    end
  end

  // A read returns every byte that its valid bits show
  a_read_valid_bytes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      compare_q |-> ((read_data ^ expect_data_q) & expect_mask_q) == '0);

  // ==========================================================================
  // Atomic runs
  // ==========================================================================

  // One run at a time, each answered by exactly one done that names its
  // tracker, after both of its writes
  logic              amo_busy_q;
  trk_idx_t          amo_trk_q;
  logic        [1:0] amo_writes_q;
  int unsigned       amo_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_busy_q   <= 1'b0;
      amo_trk_q    <= '0;
      amo_writes_q <= '0;
      amo_cycles_q <= 0;
    end else begin
      if (dat_trk_amo_done_valid) begin
        amo_busy_q <= 1'b0;
      end
      if (amo_take) begin
        amo_busy_q   <= 1'b1;
        amo_trk_q    <= trk_dat_amo.trk;
        amo_writes_q <= '0;
        amo_cycles_q <= 0;
      end else begin
        if (amo_write_valid && amo_write_ready) begin
          amo_writes_q <= amo_writes_q + 2'd1;
        end
        if (amo_busy_q) begin
          amo_cycles_q <= amo_cycles_q + 1;
        end
      end
    end
  end

  a_amo_take :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_take == (trk_dat_amo_valid && dat_trk_amo_ready));
  a_amo_one_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_take |-> !amo_busy_q || dat_trk_amo_done_valid);
  a_amo_ready_low :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_busy_q && !dat_trk_amo_done_valid |-> !dat_trk_amo_ready);
  a_amo_done_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_trk_amo_done_valid |-> amo_busy_q && dat_trk_amo_done_trk == amo_trk_q);
  a_amo_done_writes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dat_trk_amo_done_valid |-> amo_writes_q == 2'd2);
  a_amo_writes_in_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      amo_write_valid |-> amo_busy_q && !dat_trk_amo_done_valid);
  a_amo_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) amo_cycles_q < AmoLimit);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        dat_in_ready,
        dat_out_valid,
        m_axi_rready,
        m_axi_wvalid,
        dat_trk_alloc_ready,
        dat_trk_send_ready,
        dat_trk_evt_valid,
        dat_csr_unexp_valid,
        dat_trk_amo_ready,
        dat_trk_amo_done_valid,
        store_write_valid,
        store_read_valid
      }
  ));

endmodule

bind mhn_dat mhn_dat_chk #(
    .SlotW   (SlotW),
    .NumSlots(NumSlots)
) u_mhn_dat_chk (.*);
