// ============================================================================
// mhn_csr_chk.sv : Assertions bound to mhn_csr
// ============================================================================

module mhn_csr_chk
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
#(
    parameter int NUM_IRQ = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          apb_psel,
    input logic                          apb_penable,
    input logic                          apb_pwrite,
    input logic                          apb_pready,
    input logic       [  APB_DATA_W-1:0] apb_prdata,
    input logic                          apb_pslverr,
    input logic                          irq_err,
    input logic                          csr_req_open,
    input logic                          dir_csr_scrub_done,
    input logic       [     NUM_IRQ-1:0] irq_status,
    input logic       [     NUM_IRQ-1:0] irq_enable,
    input logic                          csr_dir_purge_valid,
    input set_idx_t                      csr_dir_purge_set,
    input core_id_t                      csr_dir_purge_core,
    input logic                          dir_csr_purge_ready,
    input logic                          dir_csr_purge_done,
    input logic                          purge_start,
    input logic                          purge_accept,
    input logic                          purge_refuse,
    input logic                          purge_done,
    input logic       [             2:0] purge_in_flight,
    input logic                          dir_csr_retire_ovf,
    input logic                          scrub_done,
    input logic                          snp_csr_unexp_valid,
    input logic                          snp_csr_unexp_data_valid,
    input slice_idx_t                    strap_slice_idx,
    input logic                          write_access,
    input logic       [  APB_ADDR_W-3:0] word_addr,
    input logic       [APB_DATA_W/8-1:0] apb_pstrb,
    input logic                          csr_stash_en
);

  localparam logic [APB_ADDR_W-3:0] CtrlWord = 10'(12'h008 >> 2);

  // APB: PREADY from the second cycle after reset and never an error
  //
  // This reset leaves at the second rising edge with rst_n high at the port,
  // so the first cycle after reset is the first one with it high. The reset
  // is read as sampled in the antecedents, because disable iff sees it rise
  // already at that edge.
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && $past(rst_n) && apb_psel && apb_penable |-> apb_pready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);
  a_no_ready_first_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && !$past(rst_n) |-> !apb_pready);
  a_wait_ends :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && !$past(rst_n) && apb_psel && apb_penable |=> apb_psel && apb_penable && apb_pready);
  a_no_error :
  assert property (@(posedge clk) !apb_pslverr);
  a_read_data_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !apb_psel |-> apb_prdata == '0);

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) irq_err == |(irq_status & irq_enable));

  // REQ opens once and stays open
  a_open_after_scrub :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(
      csr_req_open
  ) |-> $past(
      dir_csr_scrub_done
  ));
  a_open_stays :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) csr_req_open |=> csr_req_open);

  // Purge walker: a held request, sets in order and a bounded pipeline
  a_purge_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      csr_dir_purge_valid && !dir_csr_purge_ready |=> csr_dir_purge_valid &&
      $stable(
      csr_dir_purge_set
  ) && $stable(
      csr_dir_purge_core
  ));
  a_purge_next_set :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      csr_dir_purge_valid && dir_csr_purge_ready && (csr_dir_purge_set != SET_W'(NUM_SETS - 1)) |=>
      csr_dir_purge_valid && (csr_dir_purge_set == $past(
      csr_dir_purge_set
  ) + 1'b1));
  a_purge_first_set :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge_accept |=> csr_dir_purge_valid && (csr_dir_purge_set == '0));
  // Four directory stages and the cancelled operation that waits to go again
  a_purge_in_flight :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_in_flight <= 3'd5);
  a_purge_done_only_in_flight :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dir_csr_purge_done |-> (purge_in_flight != '0));
  a_purge_start_decided :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      purge_start |-> (purge_accept != purge_refuse));
  a_purge_refused_logged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_refuse |=> irq_status[5]);
  a_purge_idle_before_scrub :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !scrub_done |-> !csr_dir_purge_valid);
  a_retire_overflow_logged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dir_csr_retire_ovf |=> irq_status[4]);

  c_purge_done :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(purge_done));
  c_purge_refused_busy :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) purge_refuse && csr_req_open);

  // The stash enable is off in reset and moves only on a CTRL write with byte 0
  a_stash_en_reset :
  assert property (@(posedge clk) !rst_n |-> !csr_stash_en);
  a_stash_en_by_ctrl :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$stable(
      csr_stash_en
  ) |-> $past(
      write_access && (word_addr == CtrlWord) && apb_pstrb[0]
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {apb_pready, apb_pslverr, irq_err, csr_req_open, csr_stash_en}
  ));

  // A snoop response and snoop data found unexpected in one cycle
  c_unexp_rsp_and_snoop_data :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      snp_csr_unexp_valid && snp_csr_unexp_data_valid);

  int unexp_together = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && snp_csr_unexp_valid && snp_csr_unexp_data_valid) begin
      unexp_together += 1;
    end
  end

  // A test that must reach the case names the slice that must reach it
  final begin
    int expect_slice;
    if ($value$plusargs(
            "expect_unexp_together=%d", expect_slice
        ) && expect_slice == int'(strap_slice_idx) && unexp_together == 0) begin
      $error("no cycle had an unexpected snoop response and snoop data together");
    end
    if (unexp_together != 0) begin
      $display("[cover] %m: %0d cycles with an unexpected snoop response and snoop data together",
               unexp_together);
    end
  end

endmodule

bind mhn_csr mhn_csr_chk u_mhn_csr_chk (.*);
