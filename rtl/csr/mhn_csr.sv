// ============================================================================
// mhn_csr.sv : APB4 registers, error logs and interrupt
// ============================================================================

module mhn_csr
  import mhn_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  slice_idx_t                      strap_slice_idx,
    input  node_id_t                        strap_node_id,
    input  logic                            apb_psel,
    input  logic                            apb_penable,
    input  logic                            apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // Registers are words: PADDR[1:0] and PPROT are not decoded
    input  logic         [  APB_ADDR_W-1:0] apb_paddr,
    input  logic         [  APB_DATA_W-1:0] apb_pwdata,
    input  logic         [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic         [             2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            apb_pready,
    output logic         [  APB_DATA_W-1:0] apb_prdata,
    output logic                            apb_pslverr,
    output logic                            irq_err,
    output logic                            csr_req_open,
    output logic         [   NUM_CORES-1:0] csr_offline_mask,
    output logic                            csr_dir_victim_enable,
    input  logic                            req_csr_accept,
    input  logic                            req_csr_retry,
    input  logic                            req_csr_err_valid,
    input  req_err_log_t                    req_csr_err,
    input  logic                            trk_csr_unexp_valid,
    input  unexp_log_t                      trk_csr_unexp,
    input  logic                            snp_csr_unexp_valid,
    input  unexp_log_t                      snp_csr_unexp,
    input  logic                            dat_csr_unexp_valid,
    input  unexp_log_t                      dat_csr_unexp,
    input  logic                            axi_csr_werr_valid,
    input  pa_t                             axi_csr_werr_addr,
    input  logic         [             1:0] axi_csr_werr_resp,
    input  logic                            dir_csr_scrub_done,
    input  logic                            dir_csr_ecc_valid,
    input  dir_ecc_log_t                    dir_csr_ecc,
    input  logic                            dir_csr_vic_hit,
    input  logic                            dir_csr_binv_ovf,
    input  logic                            dir_csr_binv_other,
    input  logic         [         TRK_W:0] trk_csr_active
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int WordAddrWidth = APB_ADDR_W - 2;
  localparam int NumIrq = 6;
  localparam int NumReqErr = 7;
  localparam int NumCounters = 5;

  typedef enum logic [WordAddrWidth-1:0] {
    REG_ID             = WordAddrWidth'('h000 >> 2),
    REG_STRAPS         = WordAddrWidth'('h004 >> 2),
    REG_CTRL           = WordAddrWidth'('h008 >> 2),
    REG_STATUS         = WordAddrWidth'('h00C >> 2),
    REG_IRQ_STATUS     = WordAddrWidth'('h010 >> 2),
    REG_IRQ_ENABLE     = WordAddrWidth'('h014 >> 2),
    REG_OFFLINE_LO     = WordAddrWidth'('h018 >> 2),
    REG_OFFLINE_HI     = WordAddrWidth'('h01C >> 2),
    REG_PURGE_TARGET   = WordAddrWidth'('h020 >> 2),
    REG_REQERR_SEEN    = WordAddrWidth'('h030 >> 2),
    REG_REQERR_INFO    = WordAddrWidth'('h034 >> 2),
    REG_REQERR_ADDR_LO = WordAddrWidth'('h038 >> 2),
    REG_REQERR_ADDR_HI = WordAddrWidth'('h03C >> 2),
    REG_UNEXP_INFO     = WordAddrWidth'('h040 >> 2),
    REG_UNEXP_COUNT    = WordAddrWidth'('h044 >> 2),
    REG_WERR_ADDR_LO   = WordAddrWidth'('h048 >> 2),
    REG_WERR_ADDR_HI   = WordAddrWidth'('h04C >> 2),
    REG_ECC_LOG        = WordAddrWidth'('h050 >> 2),
    REG_CNT_REQ        = WordAddrWidth'('h060 >> 2),
    REG_CNT_RETRY      = WordAddrWidth'('h064 >> 2),
    REG_CNT_BINV_OVF   = WordAddrWidth'('h068 >> 2),
    REG_CNT_BINV_OTHER = WordAddrWidth'('h06C >> 2),
    REG_CNT_VIC_HIT    = WordAddrWidth'('h070 >> 2),
    REG_TRK_HWM        = WordAddrWidth'('h074 >> 2)
  } reg_e;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4D48_4E01;

  // IRQ_STATUS bits
  localparam int IrqReqErr = 0;
  localparam int IrqUnexp = 1;
  localparam int IrqMemWerr = 2;
  localparam int IrqEccUncorr = 3;
  localparam int IrqRetireOvf = 4;
  localparam int IrqPurgeRefused = 5;

  // Counter slots
  localparam int CntReq = 0;
  localparam int CntRetry = 1;
  localparam int CntBinvOvf = 2;
  localparam int CntBinvOther = 3;
  localparam int CntVicHit = 4;

  // CTRL bits
  localparam int CtrlVicEn = 0;
  localparam int CtrlPurgeStart = 1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                             access;
  logic                             write_access;
  logic         [WordAddrWidth-1:0] word_addr;
  logic         [   APB_DATA_W-1:0] byte_mask;
  logic         [   APB_DATA_W-1:0] write_bits;

  logic                             victim_enable;
  logic                             scrub_done;
  logic         [       NumIrq-1:0] irq_status;
  logic         [       NumIrq-1:0] irq_enable;
  logic         [       NumIrq-1:0] irq_set;
  logic         [       NumIrq-1:0] irq_clear;
  logic         [    NUM_CORES-1:0] offline_mask;
  logic         [       CORE_W-1:0] purge_target;
  logic                             purge_start;

  logic         [    NumReqErr-1:0] reqerr_seen;
  logic         [    NumReqErr-1:0] reqerr_seen_kept;
  req_err_log_t                     reqerr_log;
  logic                             reqerr_capture;

  logic                             unexp_any;
  unexp_log_t                       unexp_first;
  unexp_log_t                       unexp_log;
  logic         [              1:0] unexp_events;
  logic         [   APB_DATA_W-1:0] unexp_count;

  pa_t                              werr_addr;
  logic         [              1:0] werr_resp;
  dir_ecc_log_t                     ecc_log;

  logic         [  NumCounters-1:0] counter_event;
  logic         [   APB_DATA_W-1:0] counter          [NumCounters];
  logic         [          TRK_W:0] active_peak;

  logic         [   APB_DATA_W-1:0] read_data;
  logic                             apb_open;

  // ==========================================================================
  // APB access
  // ==========================================================================

  // No access completes while the registers are in reset. The open flag rises
  // in the first cycle after reset, which is never later than the access phase
  // of a transfer whose setup phase falls in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_open <= 1'b0;
    end else begin
      apb_open <= 1'b1;
    end
  end

  assign access       = apb_psel && apb_penable && apb_open;
  assign write_access = access && apb_pwrite;
  assign word_addr    = apb_paddr[APB_ADDR_W-1:2];
  assign apb_pready   = access;
  assign apb_pslverr  = 1'b0;

  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign write_bits = apb_pwdata & byte_mask;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_enable <= 1'b1;
      irq_enable    <= '0;
      offline_mask  <= '0;
      purge_target  <= '0;
    end else if (write_access) begin
      unique case (word_addr)
        REG_CTRL: begin
          if (apb_pstrb[0]) begin
            victim_enable <= apb_pwdata[CtrlVicEn];
          end
        end
        REG_IRQ_ENABLE: begin
          if (apb_pstrb[0]) begin
            irq_enable <= apb_pwdata[NumIrq-1:0];
          end
        end
        REG_OFFLINE_LO: begin
          offline_mask[31:0] <= (offline_mask[31:0] & ~byte_mask) | write_bits;
        end
        REG_OFFLINE_HI: begin
          offline_mask[63:32] <= (offline_mask[63:32] & ~byte_mask) | write_bits;
        end
        REG_PURGE_TARGET: begin
          if (apb_pstrb[0]) begin
            purge_target <= apb_pwdata[CORE_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Scrub completion is sticky until reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_done <= 1'b0;
    end else if (dir_csr_scrub_done) begin
      scrub_done <= 1'b1;
    end
  end

  // The purge walker is not built. A start before the scrub is refused.
  assign purge_start = write_access && (word_addr == REG_CTRL) && apb_pstrb[0] &&
      apb_pwdata[CtrlPurgeStart];

  assign csr_req_open = scrub_done;
  assign csr_offline_mask = offline_mask;
  assign csr_dir_victim_enable = victim_enable;

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  assign unexp_any = trk_csr_unexp_valid || snp_csr_unexp_valid || dat_csr_unexp_valid;

  always_comb begin
    irq_set                  = '0;
    irq_set[IrqReqErr]       = req_csr_err_valid;
    irq_set[IrqUnexp]        = unexp_any;
    irq_set[IrqMemWerr]      = axi_csr_werr_valid;
    irq_set[IrqEccUncorr]    = dir_csr_ecc_valid;
    // No retire-table overflow event reaches the registers yet
    irq_set[IrqRetireOvf]    = 1'b0;
    irq_set[IrqPurgeRefused] = purge_start && !scrub_done;
  end

  assign irq_clear = (write_access && (word_addr == REG_IRQ_STATUS)) ? write_bits[NumIrq-1:0] : '0;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq_err = |(irq_status & irq_enable);

  // ==========================================================================
  // Field-check error log
  // ==========================================================================

  // The log is valid exactly while a REQERR_SEEN bit is set, so the valid bit
  // is not stored.
  assign reqerr_seen_kept = reqerr_seen & ~((write_access && (word_addr == REG_REQERR_SEEN)) ?
      write_bits[NumReqErr-1:0] : '0);
  assign reqerr_capture = req_csr_err_valid && (reqerr_seen_kept == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqerr_seen <= '0;
    end else begin
      reqerr_seen <= reqerr_seen_kept |
          (req_csr_err_valid ? (NumReqErr'(1) << req_csr_err.kind) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reqerr_log <= '0;
    end else if (reqerr_capture) begin
      reqerr_log <= req_csr_err;
    end
  end

  // ==========================================================================
  // Unexpected flit log
  // ==========================================================================

  // The tracker's report goes first when several arrive in one cycle
  always_comb begin
    if (trk_csr_unexp_valid) begin
      unexp_first = trk_csr_unexp;
    end else if (snp_csr_unexp_valid) begin
      unexp_first = snp_csr_unexp;
    end else begin
      unexp_first = dat_csr_unexp;
    end
  end

  // Log registers capture while their IRQ_STATUS bit is clear, after this
  // cycle's clear, so the status bit doubles as the valid bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexp_log <= '0;
      werr_addr <= '0;
      werr_resp <= '0;
      ecc_log   <= '0;
    end else begin
      if (unexp_any && !(irq_status[IrqUnexp] && !irq_clear[IrqUnexp])) begin
        unexp_log <= unexp_first;
      end
      if (axi_csr_werr_valid && !(irq_status[IrqMemWerr] && !irq_clear[IrqMemWerr])) begin
        werr_addr <= axi_csr_werr_addr;
        werr_resp <= axi_csr_werr_resp;
      end
      if (dir_csr_ecc_valid && !(irq_status[IrqEccUncorr] && !irq_clear[IrqEccUncorr])) begin
        ecc_log <= dir_csr_ecc;
      end
    end
  end

  assign unexp_events = 2'(trk_csr_unexp_valid) + 2'(snp_csr_unexp_valid) + 2'(dat_csr_unexp_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexp_count <= '0;
    end else if (write_access && (word_addr == REG_UNEXP_COUNT)) begin
      unexp_count <= '0;
    end else begin
      unexp_count <= unexp_count + APB_DATA_W'(unexp_events);
    end
  end

  // ==========================================================================
  // Counters and tracker high-water mark
  // ==========================================================================

  always_comb begin
    counter_event               = '0;
    counter_event[CntReq]       = req_csr_accept;
    counter_event[CntRetry]     = req_csr_retry;
    counter_event[CntBinvOvf]   = dir_csr_binv_ovf;
    counter_event[CntBinvOther] = dir_csr_binv_other;
    counter_event[CntVicHit]    = dir_csr_vic_hit;
  end

  for (genvar slot = 0; slot < NumCounters; slot++) begin : gen_counter
    localparam reg_e Address = reg_e'(int'(REG_CNT_REQ) + slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[slot] <= '0;
      end else if (write_access && (word_addr == Address)) begin
        counter[slot] <= '0;
      end else if (counter_event[slot]) begin
        counter[slot] <= counter[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_peak <= '0;
    end else if (write_access && (word_addr == REG_TRK_HWM)) begin
      active_peak <= '0;
    end else if (trk_csr_active > active_peak) begin
      active_peak <= trk_csr_active;
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  always_comb begin
    read_data = '0;
    unique case (word_addr)
      REG_ID:             read_data = IdValue;
      REG_STRAPS: begin
        read_data[SLICE_W-1:0] = strap_slice_idx;
        read_data[8+:NODE_W]   = strap_node_id;
      end
      REG_CTRL:           read_data[CtrlVicEn] = victim_enable;
      REG_STATUS:         read_data[0] = scrub_done;
      REG_IRQ_STATUS:     read_data[NumIrq-1:0] = irq_status;
      REG_IRQ_ENABLE:     read_data[NumIrq-1:0] = irq_enable;
      REG_OFFLINE_LO:     read_data = offline_mask[31:0];
      REG_OFFLINE_HI:     read_data = offline_mask[63:32];
      REG_PURGE_TARGET:   read_data[CORE_W-1:0] = purge_target;
      REG_REQERR_SEEN:    read_data[NumReqErr-1:0] = reqerr_seen;
      REG_REQERR_INFO: begin
        read_data[31]        = (reqerr_seen != '0);
        read_data[2:0]       = reqerr_log.kind;
        read_data[8+:NODE_W] = reqerr_log.src_id;
        read_data[16+:5]     = reqerr_log.opcode;
      end
      REG_REQERR_ADDR_LO: read_data = reqerr_log.addr[31:0];
      REG_REQERR_ADDR_HI: read_data[15:0] = reqerr_log.addr[PA_W-1:32];
      REG_UNEXP_INFO: begin
        read_data[31]        = irq_status[IrqUnexp];
        read_data[30]        = unexp_log.is_dat;
        read_data[8+:NODE_W] = unexp_log.src_id;
        read_data[16+:TXN_W] = unexp_log.txn_id;
        read_data[27:24]     = unexp_log.opcode;
      end
      REG_UNEXP_COUNT:    read_data = unexp_count;
      REG_WERR_ADDR_LO:   read_data = werr_addr[31:0];
      REG_WERR_ADDR_HI: begin
        read_data[31]    = irq_status[IrqMemWerr];
        read_data[17:16] = werr_resp;
        read_data[15:0]  = werr_addr[PA_W-1:32];
      end
      REG_ECC_LOG: begin
        read_data[31]        = irq_status[IrqEccUncorr];
        read_data[16+:SET_W] = ecc_log.set;
        read_data[0+:WAY_W]  = ecc_log.way;
      end
      REG_CNT_REQ:        read_data = counter[CntReq];
      REG_CNT_RETRY:      read_data = counter[CntRetry];
      REG_CNT_BINV_OVF:   read_data = counter[CntBinvOvf];
      REG_CNT_BINV_OTHER: read_data = counter[CntBinvOther];
      REG_CNT_VIC_HIT:    read_data = counter[CntVicHit];
      REG_TRK_HWM:        read_data[TRK_W:0] = active_peak;
      default:            read_data = '0;
    endcase
  end

  assign apb_prdata = (apb_psel && !apb_pwrite) ? read_data : '0;

endmodule
