// ============================================================================
// mhn_csr.sv : APB4 registers, error logs and interrupt
// ============================================================================

module mhn_csr
  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_csr_regs_pkg::*;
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
    output logic                            csr_stash_en,
    input  logic                            req_csr_accept,
    input  logic                            req_csr_retry,
    input  logic                            req_csr_err_valid,
    input  req_err_log_t                    req_csr_err,
    input  logic                            trk_csr_unexp_valid,
    input  unexp_log_t                      trk_csr_unexp,
    input  logic                            snp_csr_unexp_valid,
    input  unexp_log_t                      snp_csr_unexp,
    input  logic                            snp_csr_unexp_data_valid,
    input  unexp_log_t                      snp_csr_unexp_data,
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
    input  logic         [         TRK_W:0] trk_csr_active,
    input  logic                            snp_csr_stash_offer,
    input  logic                            snp_csr_stash_accept,
    input  logic                            snp_csr_stash_decline,

    // Purge walker
    output logic     csr_dir_purge_valid,
    output set_idx_t csr_dir_purge_set,
    output core_id_t csr_dir_purge_core,
    input  logic     dir_csr_purge_ready,
    input  logic     dir_csr_purge_done,

    // Retire table
    input  retire_mask_t dir_csr_retire_valid,
    input  dir_ecc_log_t dir_csr_retire      [NUM_RETIRE],
    input  logic         dir_csr_retire_ovf,
    output retire_mask_t csr_dir_retire_free
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int WordAddrWidth = APB_ADDR_W - 2;
  localparam int NumIrq = IRQ_PURGE_REFUSED_LSB + 1;
  localparam int NumReqErr = REQERR_SEEN_KINDS_W;
  localparam int NumCounters = 8;

  // IRQ_STATUS bits
  localparam int IrqReqErr = IRQ_REQ_ERR_LSB;
  localparam int IrqUnexp = IRQ_UNEXP_LSB;
  localparam int IrqMemWerr = IRQ_MEM_WERR_LSB;
  localparam int IrqEccUncorr = IRQ_ECC_UNCORR_LSB;
  localparam int IrqRetireOvf = IRQ_RETIRE_OVF_LSB;
  localparam int IrqPurgeRefused = IRQ_PURGE_REFUSED_LSB;

  // Counter slots
  localparam int CntReq = 0;
  localparam int CntRetry = 1;
  localparam int CntBinvOvf = 2;
  localparam int CntBinvOther = 3;
  localparam int CntVicHit = 4;
  localparam int CntStashOffer = 5;
  localparam int CntStashAccept = 6;
  localparam int CntStashDecline = 7;

  localparam reg_e CounterReg[NumCounters] = '{
      REG_CNT_REQ,
      REG_CNT_RETRY,
      REG_CNT_BINV_OVF,
      REG_CNT_BINV_OTHER,
      REG_CNT_VIC_HIT,
      REG_CNT_STASH_OFFER,
      REG_CNT_STASH_ACCEPT,
      REG_CNT_STASH_DECLINE
  };

  // CTRL bits
  localparam int CtrlVicEn = CTRL_VIC_EN_LSB;
  localparam int CtrlPurgeStart = CTRL_PURGE_START_LSB;
  localparam int CtrlStashEn = CTRL_STASH_EN_LSB;

  // Purge operations in the directory pipeline at once, with margin
  localparam int InFlightW = 3;

  typedef enum logic [1:0] {
    PURGE_IDLE,
    PURGE_ISSUE,
    PURGE_DRAIN
  } purge_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                             access;
  logic                             write_access;
  logic         [WordAddrWidth-1:0] word_addr;
  logic         [   APB_DATA_W-1:0] byte_mask;
  logic         [   APB_DATA_W-1:0] write_bits;

  logic                             victim_enable;
  logic                             stash_enable;
  logic                             scrub_done;
  logic         [       NumIrq-1:0] irq_status;
  logic         [       NumIrq-1:0] irq_enable;
  logic         [       NumIrq-1:0] irq_set;
  logic         [       NumIrq-1:0] irq_clear;
  logic         [    NUM_CORES-1:0] offline_mask;
  logic         [       CORE_W-1:0] purge_target;
  logic                             purge_start;
  logic                             purge_accept;
  logic                             purge_refuse;
  purge_state_e                     purge_state;
  logic                             purge_done;
  logic                             purge_issue;
  logic                             purge_last_set;
  logic         [    InFlightW-1:0] purge_in_flight;
  logic         [    InFlightW-1:0] purge_in_flight_next;
  retire_mask_t                     retire_free;

  logic         [    NumReqErr-1:0] reqerr_seen;
  logic         [    NumReqErr-1:0] reqerr_seen_kept;
  req_err_log_t                     reqerr_log;
  logic                             reqerr_capture;

  logic                             unexp_any;
  unexp_log_t                       unexp_first;
  unexp_log_t                       unexp_log;
  logic         [              2:0] unexp_events;
  logic         [   APB_DATA_W-1:0] unexp_count;

  pa_t                              werr_addr;
  logic         [              1:0] werr_resp;
  dir_ecc_log_t                     ecc_log;

  logic         [  NumCounters-1:0] counter_event;
  logic         [   APB_DATA_W-1:0] counter              [NumCounters];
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
      stash_enable  <= 1'b0;
      irq_enable    <= '0;
      offline_mask  <= '0;
      purge_target  <= '0;
    end else if (write_access) begin
      unique case (word_addr)
        REG_CTRL: begin
          if (apb_pstrb[0]) begin
            victim_enable <= apb_pwdata[CtrlVicEn];
            stash_enable  <= apb_pwdata[CtrlStashEn];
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

  assign purge_start = write_access && (word_addr == REG_CTRL) && apb_pstrb[0] &&
      apb_pwdata[CtrlPurgeStart];

  assign csr_req_open = scrub_done;
  assign csr_offline_mask = offline_mask;
  assign csr_dir_victim_enable = victim_enable;
  assign csr_stash_en = stash_enable;

  // ==========================================================================
  // Purge walker
  // ==========================================================================

  // One purge operation per set, issued as fast as the directory port takes
  // them. The walk ends when the operation of the last set has decided.
  assign purge_accept = purge_start && scrub_done && (purge_state == PURGE_IDLE);
  assign purge_refuse = purge_start && !purge_accept;

  assign csr_dir_purge_valid = (purge_state == PURGE_ISSUE);
  assign purge_issue = csr_dir_purge_valid && dir_csr_purge_ready;
  assign purge_last_set = (csr_dir_purge_set == SET_W'(NUM_SETS - 1));
  assign purge_in_flight_next = purge_in_flight + InFlightW'(purge_issue) -
      InFlightW'(dir_csr_purge_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_state        <= PURGE_IDLE;
      purge_done         <= 1'b0;
      purge_in_flight    <= '0;
      csr_dir_purge_set  <= '0;
      csr_dir_purge_core <= '0;
    end else begin
      purge_in_flight <= purge_in_flight_next;
      unique case (purge_state)
        PURGE_IDLE: begin
          if (purge_accept) begin
            purge_state        <= PURGE_ISSUE;
            purge_done         <= 1'b0;
            csr_dir_purge_set  <= '0;
            csr_dir_purge_core <= purge_target;
          end
        end
        PURGE_ISSUE: begin
          if (purge_issue) begin
            csr_dir_purge_set <= csr_dir_purge_set + 1'b1;
            if (purge_last_set) begin
              purge_state <= PURGE_DRAIN;
            end
          end
        end
        PURGE_DRAIN: begin
          if (purge_in_flight_next == '0) begin
            purge_state <= PURGE_IDLE;
            purge_done  <= 1'b1;
          end
        end
        default: purge_state <= PURGE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Retire table
  // ==========================================================================

  // Registered, so that no APB input reaches the directory in one cycle
  assign retire_free = (write_access && (word_addr == REG_RETIRE_FREE) && apb_pstrb[0]) ?
      apb_pwdata[NUM_RETIRE-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dir_retire_free <= '0;
    end else begin
      csr_dir_retire_free <= retire_free;
    end
  end

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  assign unexp_any = (unexp_events != '0);

  always_comb begin
    irq_set                  = '0;
    irq_set[IrqReqErr]       = req_csr_err_valid;
    irq_set[IrqUnexp]        = unexp_any;
    irq_set[IrqMemWerr]      = axi_csr_werr_valid;
    irq_set[IrqEccUncorr]    = dir_csr_ecc_valid;
    irq_set[IrqRetireOvf]    = dir_csr_retire_ovf;
    irq_set[IrqPurgeRefused] = purge_refuse;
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

  // Several reports in one cycle are all counted, and the log takes the RSP in
  // flit, then snoop data, then any other DAT in flit
  always_comb begin
    if (trk_csr_unexp_valid) begin
      unexp_first = trk_csr_unexp;
    end else if (snp_csr_unexp_valid) begin
      unexp_first = snp_csr_unexp;
    end else if (snp_csr_unexp_data_valid) begin
      unexp_first = snp_csr_unexp_data;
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

  assign unexp_events = 3'(trk_csr_unexp_valid) + 3'(snp_csr_unexp_valid) +
      3'(snp_csr_unexp_data_valid) + 3'(dat_csr_unexp_valid);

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
    counter_event                  = '0;
    counter_event[CntReq]          = req_csr_accept;
    counter_event[CntRetry]        = req_csr_retry;
    counter_event[CntBinvOvf]      = dir_csr_binv_ovf;
    counter_event[CntBinvOther]    = dir_csr_binv_other;
    counter_event[CntVicHit]       = dir_csr_vic_hit;
    counter_event[CntStashOffer]   = snp_csr_stash_offer;
    counter_event[CntStashAccept]  = snp_csr_stash_accept;
    counter_event[CntStashDecline] = snp_csr_stash_decline;
  end

  for (genvar slot = 0; slot < NumCounters; slot++) begin : gen_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[slot] <= '0;
      end else if (write_access && (word_addr == CounterReg[slot])) begin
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

  logic [$clog2(NUM_RETIRE)-1:0] retire_index;

  assign retire_index = word_addr[$clog2(NUM_RETIRE)-1:0];

  always_comb begin
    read_data = '0;
    unique case (word_addr)
      REG_ID:                read_data = ID_RESET;
      REG_STRAPS: begin
        read_data[SLICE_W-1:0] = strap_slice_idx;
        read_data[8+:NODE_W]   = strap_node_id;
      end
      REG_CTRL: begin
        read_data[CtrlVicEn]   = victim_enable;
        read_data[CtrlStashEn] = stash_enable;
      end
      REG_STATUS: begin
        read_data[STATUS_SCRUB_DONE_LSB] = scrub_done;
        read_data[STATUS_PURGE_BUSY_LSB] = (purge_state != PURGE_IDLE);
        read_data[STATUS_PURGE_DONE_LSB] = purge_done;
      end
      REG_IRQ_STATUS:        read_data[NumIrq-1:0] = irq_status;
      REG_IRQ_ENABLE:        read_data[NumIrq-1:0] = irq_enable;
      REG_OFFLINE_LO:        read_data = offline_mask[31:0];
      REG_OFFLINE_HI:        read_data = offline_mask[63:32];
      REG_PURGE_TARGET:      read_data[CORE_W-1:0] = purge_target;
      REG_REQERR_SEEN:       read_data[NumReqErr-1:0] = reqerr_seen;
      REG_REQERR_INFO: begin
        read_data[31]        = (reqerr_seen != '0);
        read_data[2:0]       = reqerr_log.kind;
        read_data[8+:NODE_W] = reqerr_log.src_id;
        read_data[16+:5]     = reqerr_log.opcode;
      end
      REG_REQERR_ADDR_LO:    read_data = reqerr_log.addr[31:0];
      REG_REQERR_ADDR_HI:    read_data[15:0] = reqerr_log.addr[PA_W-1:32];
      REG_UNEXP_INFO: begin
        read_data[31]        = irq_status[IrqUnexp];
        read_data[30]        = unexp_log.is_dat;
        read_data[8+:NODE_W] = unexp_log.src_id;
        read_data[16+:TXN_W] = unexp_log.txn_id;
        read_data[27:24]     = unexp_log.opcode;
      end
      REG_UNEXP_COUNT:       read_data = unexp_count;
      REG_WERR_ADDR_LO:      read_data = werr_addr[31:0];
      REG_WERR_ADDR_HI: begin
        read_data[31]    = irq_status[IrqMemWerr];
        read_data[17:16] = werr_resp;
        read_data[15:0]  = werr_addr[PA_W-1:32];
      end
      REG_ECC_LOG: begin
        read_data[ECC_LOG_VALID_LSB]      = irq_status[IrqEccUncorr];
        read_data[ECC_LOG_SET_LSB+:SET_W] = ecc_log.set;
        read_data[ECC_LOG_WAY_LSB+:WAY_W] = ecc_log.way;
      end
      REG_RETIRE0, REG_RETIRE1, REG_RETIRE2, REG_RETIRE3, REG_RETIRE4, REG_RETIRE5, REG_RETIRE6,
      REG_RETIRE7: begin
        read_data[RETIRE_VALID_LSB]      = dir_csr_retire_valid[retire_index];
        read_data[RETIRE_SET_LSB+:SET_W] = dir_csr_retire[retire_index].set;
        read_data[RETIRE_WAY_LSB+:WAY_W] = dir_csr_retire[retire_index].way;
      end
      REG_CNT_REQ:           read_data = counter[CntReq];
      REG_CNT_RETRY:         read_data = counter[CntRetry];
      REG_CNT_BINV_OVF:      read_data = counter[CntBinvOvf];
      REG_CNT_BINV_OTHER:    read_data = counter[CntBinvOther];
      REG_CNT_VIC_HIT:       read_data = counter[CntVicHit];
      REG_CNT_STASH_OFFER:   read_data = counter[CntStashOffer];
      REG_CNT_STASH_ACCEPT:  read_data = counter[CntStashAccept];
      REG_CNT_STASH_DECLINE: read_data = counter[CntStashDecline];
      REG_TRK_HWM:           read_data[TRK_W:0] = active_peak;
      default:               read_data = '0;
    endcase
  end

  assign apb_prdata = (apb_psel && !apb_pwrite) ? read_data : '0;

endmodule
