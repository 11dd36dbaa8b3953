// ============================================================================
// mhn_test_base.svh  Common steps of the top-level tests
// ============================================================================

// Register offsets
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_STRAPS = 12'h004;
localparam bit [11:0] REG_CTRL = 12'h008;
localparam bit [11:0] REG_STATUS = 12'h00c;
localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
localparam bit [11:0] REG_OFFLINE_LO = 12'h018;
localparam bit [11:0] REG_OFFLINE_HI = 12'h01c;
localparam bit [11:0] REG_PURGE_TARGET = 12'h020;
localparam bit [11:0] REG_REQERR_SEEN = 12'h030;
localparam bit [11:0] REG_REQERR_INFO = 12'h034;
localparam bit [11:0] REG_REQERR_ADDR_LO = 12'h038;
localparam bit [11:0] REG_REQERR_ADDR_HI = 12'h03c;
localparam bit [11:0] REG_UNEXP_INFO = 12'h040;
localparam bit [11:0] REG_UNEXP_COUNT = 12'h044;
localparam bit [11:0] REG_WERR_ADDR_LO = 12'h048;
localparam bit [11:0] REG_WERR_ADDR_HI = 12'h04c;
localparam bit [11:0] REG_CNT_REQ = 12'h060;
localparam bit [11:0] REG_CNT_RETRY = 12'h064;
localparam bit [11:0] REG_CNT_BINV_OVF = 12'h068;
localparam bit [11:0] REG_CNT_BINV_OTHER = 12'h06c;
localparam bit [11:0] REG_CNT_VIC_HIT = 12'h070;
localparam bit [11:0] REG_TRK_HWM = 12'h074;
localparam bit [11:0] REG_CNT_STASH_OFFER = 12'h0a0;
localparam bit [11:0] REG_CNT_STASH_ACCEPT = 12'h0a4;
localparam bit [11:0] REG_CNT_STASH_DECLINE = 12'h0a8;

localparam bit [31:0] ID_VALUE = 32'h4d48_4e11;

// Interrupt status bits
localparam int IRQ_REQ_ERR = 0;
localparam int IRQ_UNEXP = 1;
localparam int IRQ_MEM_WERR = 2;
localparam int IRQ_PURGE_REFUSED = 5;

class mhn_test;

  mhn_env env;
  int     next_tag;

  function new(mhn_env env);
    this.env = env;
    next_tag = 'h100 + $urandom_range(255, 0);
  endfunction

  virtual task run();
  endtask

  // Reset both slices and wait for the directory scrub
  task boot();
    env.reset();
    env.wait_scrub();
  endtask

  // A line of the given slice that no earlier step used
  function line_addr_t fresh_line(int slice, int set = -1);
    bit [47:0] pa;
    if (set < 0) set = $urandom_range(NUM_SETS - 1, 0);
    next_tag++;
    pa = mhn_addr::make_pa(26'(next_tag), 11'(set), slice);
    env.add_pool_line(mhn_addr::line_of(pa));
    return mhn_addr::line_of(pa);
  endfunction

  task request(int core, req_op_e opcode, line_addr_t line, output mhn_core_req handle);
    env.do_request(core, opcode, line, handle);
  endtask

  // One I/O request from node 64 + index, waited for
  task io_request(int index, req_op_e opcode, line_addr_t line, output mhn_io_req handle);
    handle = env.ios[index].queue_request(opcode, line);
    env.wait_io_done(handle);
  endtask

  task read_shared(int core, line_addr_t line);
    mhn_core_req handle;
    request(core, REQ_READ_SHARED, line, handle);
  endtask

  task read_unique(int core, line_addr_t line);
    mhn_core_req handle;
    request(core, REQ_READ_UNIQUE, line, handle);
  endtask

  // EX(owner) with the owner in UC, or UD when dirty is set
  task make_owned(int owner, line_addr_t line, bit dirty);
    read_unique(owner, line);
    if (dirty) env.cores[owner].store(line);
  endtask

  // SH1 to SH3 from pointers, COARSE from four or more sharers; each
  // sharer after the first reads from the previous owner or from memory
  task make_shared(line_addr_t line, int sharers[$]);
    mhn_core_req handle;
    foreach (sharers[index]) begin
      request(sharers[index], REQ_READ_SHARED, line, handle);
    end
    if (sharers.size() == 1) begin
      // A lone reader is granted UC; a second read turns the entry to SH2,
      // and its Evict leaves SH1
      request(sharers[0] == 63 ? 62 : 63, REQ_READ_SHARED, line, handle);
      request(sharers[0] == 63 ? 62 : 63, REQ_EVICT, line, handle);
    end
  endtask

  function void expect_state(line_addr_t line, string expected);
    string seen;
    seen = env.model.state_of(line).str();
    if (seen != expected) begin
      mhn_log::error($sformatf(
                     "%s: model state %s, expected %s", mhn_addr::str(line), seen, expected));
    end
  endfunction

  function void expect_grant(mhn_core_req handle, cstate_e granted, int source = -1);
    if (!handle.done || handle.err != ERR_OK) begin
      mhn_log::error($sformatf(
                     "%s txn %0d on %s not completed without error",
                     handle.opcode.name(),
                     handle.txn,
                     mhn_addr::str(
                         handle.line
                     )
                     ));
      return;
    end
    if (handle.granted != granted) begin
      mhn_log::error($sformatf(
                     "%s txn %0d on %s granted %s, expected %s",
                     handle.opcode.name(),
                     handle.txn,
                     mhn_addr::str(
                         handle.line
                     ),
                     handle.granted.name(),
                     granted.name()
                     ));
    end
    if (source >= 0 && handle.data_source != source) begin
      mhn_log::error($sformatf(
                     "%s txn %0d on %s data from %0d, expected %0d",
                     handle.opcode.name(),
                     handle.txn,
                     mhn_addr::str(
                         handle.line
                     ),
                     handle.data_source,
                     source
                     ));
    end
  endfunction

  // Drain, then compare caches, memory and directories
  task checkpoint();
    env.wait_quiet();
    env.check_quiet();
  endtask

  task read_reg(int slice, bit [11:0] addr, output bit [31:0] value);
    env.apbs[slice].read(addr, value);
  endtask

  task write_reg(int slice, bit [11:0] addr, bit [31:0] value);
    env.apbs[slice].write(addr, value);
  endtask

  task expect_reg(int slice, bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    read_reg(slice, addr, value);
    if ((value & mask) != (expected & mask)) begin
      mhn_log::error($sformatf(
                     "slice %0d %s: register %03h reads %08h, expected %08h under %08h",
                     slice,
                     what,
                     addr,
                     value,
                     expected,
                     mask
                     ));
    end
  endtask

  // CTRL is written whole, with STASH_EN as the test last set it
  bit stash_enabled[TB_SLICES];

  task set_victim_enable(int slice, bit enable);
    write_reg(slice, REG_CTRL, {29'h0, stash_enabled[slice], 1'b0, enable});
  endtask

  task set_stash_enable(int slice, bit enable, bit victims = 1'b1);
    stash_enabled[slice] = enable;
    write_reg(slice, REG_CTRL, {29'h0, enable, 1'b0, victims});
  endtask

  // The counters of both causes together against the back-invalidations that
  // the ports showed since reset
  task check_binv_counters(int slice, output bit [31:0] overflow, output bit [31:0] other);
    read_reg(slice, REG_CNT_BINV_OVF, overflow);
    read_reg(slice, REG_CNT_BINV_OTHER, other);
    if (overflow + other != env.model.binv_starts[slice]) begin
      mhn_log::error($sformatf(
                     "slice %0d: CNT_BINV_OVF %0d plus CNT_BINV_OTHER %0d, but %0d back-invalidations at the ports",
                     slice,
                     overflow,
                     other,
                     env.model.binv_starts[slice]
                     ));
    end
  endtask

  // Waits for a number of back-invalidations of a slice, with a limit
  task wait_binv_starts(int slice, int count, int limit = 5000);
    int unsigned start;
    start = mhn_log::cycle;
    while (env.model.binv_starts[slice] < count) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > limit) begin
        env.report_stuck();
        mhn_log::fatal($sformatf(
                       "slice %0d: %0d of %0d back-invalidations in %0d cycles",
                       slice,
                       env.model.binv_starts[slice],
                       count,
                       limit
                       ));
      end
    end
  endtask

  function void no_backpressure();
    env.cfg.input_gap_pct    = 0;
    env.cfg.output_stall_pct = 0;
    env.cfg.axi_stall_pct    = 0;
  endfunction

endclass
