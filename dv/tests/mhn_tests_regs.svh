// ============================================================================
// mhn_tests_regs.svh  Register map tests at the top level
// ============================================================================

typedef enum int {
  ACCESS_RO  = 0,
  ACCESS_RW  = 1,
  ACCESS_W1C = 2,
  ACCESS_WO  = 3,
  ACCESS_CLR = 4,
  ACCESS_CNT = 5
} reg_access_e;

typedef struct {
  string               name;
  bit [11:0]           offset;
  reg_access_e access;
  bit [31:0]           reset;
  bit [31:0]           defined;
  bit [31:0]           writable;
} reg_spec_t;

localparam int RetireEntries = 8;
localparam int IrqBits = 6;
localparam bit [31:0] IrqMask = 32'h3f;

// ----------------------------------------------------------------------------
// Common steps of the register tests
// ----------------------------------------------------------------------------

class mhn_reg_test extends mhn_victim_test;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Set, way and valid of ECC_LOG and RETIRE0 to RETIRE7
  static function bit [31:0] set_way_mask();
    return 32'h8000_000f | (((32'h1 << SET_W) - 1) << 16);
  endfunction

  // The register map of the specification, with the bits each register
  // defines and the bits that read back what was written
  function void spec_map(int slice, ref reg_spec_t map[$]);
    bit [31:0] straps;
    straps = {17'h0, 7'(HOME_NODE_BASE + slice), 3'h0, 5'(slice)};
    map = '{
        '{"ID", 12'h000, ACCESS_RO, ID_VALUE, 32'hffff_ffff, 32'h0},
        '{"STRAPS", 12'h004, ACCESS_RO, straps, 32'h0000_7f1f, 32'h0},
        '{"CTRL", 12'h008, ACCESS_RW, 32'h1, 32'h7, 32'h5},
        '{"STATUS", 12'h00c, ACCESS_RO, 32'h0, 32'h7, 32'h0},
        '{"IRQ_STATUS", 12'h010, ACCESS_W1C, 32'h0, IrqMask, 32'h0},
        '{"IRQ_ENABLE", 12'h014, ACCESS_RW, 32'h0, IrqMask, IrqMask},
        '{"OFFLINE_LO", 12'h018, ACCESS_RW, 32'h0, 32'hffff_ffff, 32'hffff_ffff},
        '{"OFFLINE_HI", 12'h01c, ACCESS_RW, 32'h0, 32'hffff_ffff, 32'hffff_ffff},
        '{"PURGE_TARGET", 12'h020, ACCESS_RW, 32'h0, 32'h3f, 32'h3f},
        '{"REQERR_SEEN", 12'h030, ACCESS_W1C, 32'h0, 32'h7f, 32'h0},
        '{"REQERR_INFO", 12'h034, ACCESS_RO, 32'h0, 32'h801f_7f07, 32'h0},
        '{"REQERR_ADDR_LO", 12'h038, ACCESS_RO, 32'h0, 32'hffff_ffff, 32'h0},
        '{"REQERR_ADDR_HI", 12'h03c, ACCESS_RO, 32'h0, 32'h0000_ffff, 32'h0},
        '{"UNEXP_INFO", 12'h040, ACCESS_RO, 32'h0, 32'hcfff_7f00, 32'h0},
        '{"UNEXP_COUNT", 12'h044, ACCESS_CLR, 32'h0, 32'hffff_ffff, 32'h0},
        '{"WERR_ADDR_LO", 12'h048, ACCESS_RO, 32'h0, 32'hffff_ffff, 32'h0},
        '{"WERR_ADDR_HI", 12'h04c, ACCESS_RO, 32'h0, 32'h8003_ffff, 32'h0},
        '{"ECC_LOG", 12'h050, ACCESS_RO, 32'h0, set_way_mask(), 32'h0},
        '{"RETIRE_FREE", 12'h054, ACCESS_WO, 32'h0, 32'h0, 32'h0},
        '{"CNT_REQ", 12'h060, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_RETRY", 12'h064, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_BINV_OVF", 12'h068, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_BINV_OTHER", 12'h06c, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_VIC_HIT", 12'h070, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"TRK_HWM", 12'h074, ACCESS_CLR, 32'h0, 32'h7f, 32'h0},
        '{"CNT_STASH_OFFER", 12'h0a0, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_STASH_ACCEPT", 12'h0a4, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0},
        '{"CNT_STASH_DECLINE", 12'h0a8, ACCESS_CNT, 32'h0, 32'hffff_ffff, 32'h0}
    };
    for (int entry = 0; entry < RetireEntries; entry++) begin
      map.push_back('{$sformatf("RETIRE%0d", entry), REG_RETIRE0 + 12'(4 * entry), ACCESS_RO, 32'h0,
                    set_way_mask(), 32'h0});
    end
  endfunction

  static function bit mapped(bit [11:0] offset);
    return offset <= 12'h020 || (offset >= 12'h030 && offset <= 12'h054) ||
        (offset >= 12'h060 && offset <= 12'h074) || (offset >= 12'h080 && offset <= 12'h0a8);
  endfunction

  // Sets of slice 0 that no request has reached and no earlier call gave
  int given_sets[int];

  function void empty_sets(int count, ref int sets[$]);
    sets.delete();
    while (sets.size() < count) begin
      int set;
      set = $urandom_range(NUM_SETS - 1, 0);
      if (env.touched_sets[0].exists(set) || given_sets.exists(set)) continue;
      given_sets[set] = 1'b1;
      sets.push_back(set);
    end
  endfunction

  // A write and a read with no idle cycle between them: PSEL stays high and
  // the read's setup phase follows the write's access phase
  task write_then_read(int slice, bit [11:0] write_addr, bit [31:0] data, bit [11:0] read_addr,
                       output bit [31:0] value);
    virtual mhn_port_if vif;
    vif = env.apbs[slice].vif;
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b1;
    vif.paddr   = write_addr;
    vif.pwdata  = data;
    vif.pstrb   = 4'hf;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    if (!vif.pready)
      mhn_log::error($sformatf("apb %0d: wait state on write of %h", slice, write_addr));
    @(negedge vif.clk);
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = read_addr;
    vif.pwdata  = '0;
    vif.pstrb   = 4'h0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    if (!vif.pready)
      mhn_log::error($sformatf("apb %0d: wait state on read of %h", slice, read_addr));
    value = vif.prdata;
    @(negedge vif.clk);
    env.apbs[slice].idle();
  endtask

  task write_strobed(int slice, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
    env.apbs[slice].write_strobed(addr, data, strobe);
  endtask

  // A read whose bits outside the defined fields must be zero
  task read_defined(int slice, reg_spec_t spec, output bit [31:0] value);
    read_reg(slice, spec.offset, value);
    if ((value & ~spec.defined) != 0) begin
      mhn_log::error($sformatf(
                     "slice %0d %s reads %08h, reserved bits %08h set",
                     slice,
                     spec.name,
                     value,
                     value & ~spec.defined
                     ));
    end
  endtask

  // Sampled at a falling edge, clear of the update at the rising edge
  task expect_irq(int slice, bit expected, string what);
    env.wait_cycles(2);
    @(negedge env.vifs[slice].clk);
    if (env.vifs[slice].irq_err !== expected) begin
      mhn_log::error(
          $sformatf(
          "slice %0d: irq_err %b %s, expected %b", slice, env.vifs[slice].irq_err, what, expected));
    end
  endtask

  // Every register of the map at its reset value, with STATUS read as given
  task expect_reset_values(int slice, bit [31:0] status, string when);
    reg_spec_t map[$];
    spec_map(slice, map);
    foreach (map[index]) begin
      bit [31:0] expected;
      expected = map[index].offset == REG_STATUS ? status : map[index].reset;
      expect_reg(slice, map[index].offset, '1, expected, {map[index].name, " ", when});
    end
  endtask

  // The setup phase is driven from the falling edge after the second rising
  // edge with rst_n high, which is the first cycle after reset
  task after_release();
    @(negedge env.vifs[0].clk);
  endtask

endclass

// ----------------------------------------------------------------------------
// Every register and field: reset, patterns, events, W1C, counters, effects
// ----------------------------------------------------------------------------

class test_reg_readback extends mhn_reg_test;
  localparam int Purged = 45;
  localparam int Sharer = 46;

  int checks;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task check_value(int slice, reg_spec_t spec, bit [31:0] expected, string what);
    bit [31:0] value;
    read_defined(slice, spec, value);
    if (value != expected) begin
      mhn_log::error(
          $sformatf(
          "slice %0d %s %s: reads %08h, expected %08h", slice, spec.name, what, value, expected));
    end
    checks++;
  endtask

  function reg_spec_t spec_of(string name);
    reg_spec_t map[$];
    spec_map(0, map);
    foreach (map[index]) if (map[index].name == name) return map[index];
    mhn_log::fatal($sformatf("no register %s in the map", name));
  endfunction

  // --------------------------------------------------------------------------
  // Access kinds with no events
  // --------------------------------------------------------------------------

  // Slice 1 gets the reset values and the patterns of its own map, and
  // slice 0 also the walking ones, strobes, address bits and aliases
  task patterns(int slice);
    reg_spec_t map[$];
    bit [31:0] previous;
    spec_map(slice, map);

    // Reset values and reserved bits
    foreach (map[index]) begin
      check_value(slice, map[index], map[index].offset == REG_STATUS ? 32'h1 : map[index].reset,
                  "after the scrub");
    end

    foreach (map[index]) begin
      reg_spec_t spec;
      spec = map[index];
      case (spec.access)
        ACCESS_RW: begin
          // CTRL bit 1 starts a purge and is written in the purge step only
          bit [31:0] patterns_written[$];
          patterns_written = '{32'hffff_ffff, 32'h0, 32'h5555_5555, 32'haaaa_aaaa};
          for (int bit_index = 0; bit_index < 32 && slice == 0; bit_index++) begin
            if (spec.writable[bit_index]) patterns_written.push_back(32'h1 << bit_index);
          end
          foreach (patterns_written[step]) begin
            bit [31:0] data;
            data = patterns_written[step];
            if (spec.offset == REG_CTRL) data[1] = 1'b0;
            write_reg(slice, spec.offset, data);
            check_value(slice, spec, data & spec.writable, $sformatf("after writing %08h", data));
          end
          write_reg(slice, spec.offset, spec.reset);
        end
        ACCESS_CLR, ACCESS_CNT, ACCESS_WO, ACCESS_W1C, ACCESS_RO: begin
          read_reg(slice, spec.offset, previous);
          if (spec.offset == REG_STATUS) previous = 32'h1;
          write_reg(slice, spec.offset, 32'hffff_ffff);
          check_value(slice, spec,
                      spec.access inside {ACCESS_CLR, ACCESS_CNT, ACCESS_WO} ? 32'h0 : previous,
                      "after writing ones");
          write_reg(slice, spec.offset, 32'h0);
          check_value(slice, spec,
                      spec.access inside {ACCESS_CLR, ACCESS_CNT, ACCESS_WO} ? 32'h0 : previous,
                      "after writing zeros");
        end
        default: mhn_log::fatal($sformatf("%s has no access kind", spec.name));
      endcase
    end

    // A writing of all ones to STATUS must not have started a purge
    check_value(slice, spec_of("STATUS"), 32'h1, "after the writes");

    // Byte strobes of the RW registers
    foreach (map[index]) begin
      if (map[index].access != ACCESS_RW || slice != 0) continue;
      for (int lane = 0; lane < 4; lane++) begin
        bit [31:0] data;
        bit [31:0] lane_mask;
        lane_mask = 32'hff << (8 * lane);
        data = 32'hffff_ffff;
        if (map[index].offset == REG_CTRL) data = 32'hffff_fffd;
        write_reg(slice, map[index].offset, 32'h0);
        write_strobed(slice, map[index].offset, data, 4'(1 << lane));
        check_value(slice, map[index], data & lane_mask & map[index].writable, $sformatf(
                    "after a write of lane %0d", lane));
        write_strobed(slice, map[index].offset, 32'h0, 4'hf & ~4'(1 << lane));
        check_value(slice, map[index], data & lane_mask & map[index].writable, $sformatf(
                    "after a write of every lane but %0d", lane));
        write_reg(slice, map[index].offset, map[index].reset);
      end
    end

    // Back-to-back transfers see the write just made
    if (slice == 0) begin
      bit [31:0] value;
      write_then_read(slice, REG_OFFLINE_LO, 32'h1234_5678, REG_OFFLINE_LO, value);
      if (value != 32'h1234_5678) begin
        mhn_log::error($sformatf("OFFLINE_LO reads %08h right after a write of 12345678", value));
      end
      write_then_read(slice, REG_OFFLINE_HI, 32'h8765_4321, REG_OFFLINE_LO, value);
      if (value != 32'h1234_5678) begin
        mhn_log::error($sformatf("OFFLINE_LO reads %08h right after a write of OFFLINE_HI", value));
      end
      write_then_read(slice, REG_OFFLINE_LO, 32'h0, REG_OFFLINE_HI, value);
      if (value != 32'h8765_4321) begin
        mhn_log::error($sformatf("OFFLINE_HI reads %08h right after a write of OFFLINE_LO", value));
      end
      write_then_read(slice, REG_OFFLINE_HI, 32'h0, REG_OFFLINE_HI, value);
      if (value != 32'h0) begin
        mhn_log::error($sformatf("OFFLINE_HI reads %08h right after a write of 0", value));
      end
      checks += 4;
    end

    // PADDR[1:0] is ignored on reads and writes
    for (int low = 1; low < 4 && slice == 0; low++) begin
      bit [31:0] value;
      bit        slverr;
      env.apbs[slice].transfer(1'b0, REG_ID | 12'(low), '0, value, slverr);
      if (value != ID_VALUE) begin
        mhn_log::error($sformatf("slice %0d: ID at offset %0d reads %08h", slice, low, value));
      end
      env.apbs[slice].write(REG_PURGE_TARGET | 12'(low), 32'(low * 9));
      check_value(slice, spec_of("PURGE_TARGET"), 32'(low * 9), $sformatf(
                  "written at offset %03h", REG_PURGE_TARGET | 12'(low)));
    end
    write_reg(slice, REG_PURGE_TARGET, 0);

    // Unmapped offsets read 0, ignore writes and alias no register
    begin
      bit [11:0] offsets[$];
      for (int offset = 'h000; offset < 'h100; offset += 4) begin
        if (!mapped(12'(offset))) offsets.push_back(12'(offset));
      end
      if (slice == 0) begin
        for (int offset = 'h100; offset < 'h1000; offset += 'h100) begin
          offsets.push_back(12'(offset) | REG_CTRL);
          offsets.push_back(12'(offset) | REG_OFFLINE_LO);
          offsets.push_back(12'(offset) | REG_IRQ_ENABLE);
        end
      end
      offsets.push_back(12'hffc);
      foreach (offsets[index]) begin
        bit [31:0] value;
        bit        slverr;
        // A write of ones to an alias of CTRL would start a purge if the decode
        // were partial, which the check of STATUS below shows
        write_reg(slice, offsets[index], 32'hffff_ffff);
        env.apbs[slice].transfer(1'b0, offsets[index], '0, value, slverr);
        if (value != 0 || slverr) begin
          mhn_log::error($sformatf(
                         "slice %0d: unmapped %03h reads %08h, PSLVERR %b",
                         slice,
                         offsets[index],
                         value,
                         slverr
                         ));
        end
        checks++;
      end
    end
    foreach (map[index]) begin
      check_value(slice, map[index], map[index].offset == REG_STATUS ? 32'h1 : map[index].reset,
                  "after the writes to unmapped offsets");
    end
  endtask

  // --------------------------------------------------------------------------
  // REQERR_SEEN, REQERR_INFO and REQERR_ADDR from refused requests
  // --------------------------------------------------------------------------

  task refused(req_flit_t flit, int core, output int source);
    mhn_core_req handle;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    if (core >= 0) begin
      handle = env.cores[core].issue_raw(flit);
      env.wait_done(handle);
      if (handle.err != ERR_NDERR) begin
        mhn_log::error($sformatf("refused request: Comp err %s, expected NDERR", handle.err.name()
                       ));
      end
      source = core;
    end else begin
      env.xbar.send_req(flit);
      env.wait_cycles(200);
      source = int'(flit.src_id);
    end
    env.wait_quiet();
  endtask

  function bit [31:0] info_of(int kind, req_flit_t flit, int source);
    return 32'h8000_0000 | (32'(flit.opcode) << 16) | (32'(source) << 8) | 32'(kind);
  endfunction

  task field_checks();
    reg_spec_t         seen;
    reg_spec_t         info;
    reg_spec_t         addr_lo;
    reg_spec_t         addr_hi;
    req_flit_t         flit;
    req_flit_t         first;
    line_addr_t        line;
    line_addr_t        other;
    int                source;
    bit         [31:0] logged;
    seen    = spec_of("REQERR_SEEN");
    info    = spec_of("REQERR_INFO");
    addr_lo = spec_of("REQERR_ADDR_LO");
    addr_hi = spec_of("REQERR_ADDR_HI");
    line    = fresh_line(0);
    other   = fresh_line(1);
    write_reg(0, REG_CNT_REQ, 0);

    // A misaligned atomic is logged first, because its address is a byte address
    flit        = '0;
    flit.opcode = REQ_ATOMIC_STORE;
    flit.addr   = mhn_addr::pa_of(line) | 48'h2b;
    flit.size   = 3'd2;
    refused(flit, 30, source);
    first  = flit;
    logged = info_of(FIELD_ATOMIC, flit, source);
    check_value(0, seen, 32'h1 << FIELD_ATOMIC, "after an atomic alignment error");
    check_value(0, info, logged, "after an atomic alignment error");
    check_value(0, addr_lo, flit.addr[31:0], "after an atomic alignment error");
    check_value(0, addr_hi, 32'(flit.addr[47:32]), "after an atomic alignment error");

    // The other kinds set their bits and leave the log alone
    flit        = '0;
    flit.opcode = req_op_e'(5'h1f);
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, 30, source);
    flit        = '0;
    flit.src_id = node_id_t'(80);
    flit.txn_id = 8'h11;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, -1, source);
    flit        = '0;
    flit.opcode = REQ_READ_ONCE;
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, 30, source);
    flit        = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(other);
    refused(flit, 30, source);
    flit          = '0;
    flit.opcode   = REQ_READ_SHARED;
    flit.addr     = mhn_addr::pa_of(line);
    flit.credited = 1'b1;
    env.rule_check.allowed_violations++;
    refused(flit, 30, source);
    write_reg(0, REG_OFFLINE_LO, 32'(1 << 30));
    env.model.set_offline(0, 30, 1'b1);
    flit        = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, 30, source);
    write_reg(0, REG_OFFLINE_LO, 32'h0);
    env.model.set_offline(0, 30, 1'b0);
    check_value(0, seen, 32'h7f, "after every kind");
    check_value(0, info, logged, "after every kind");
    check_value(0, addr_lo, first.addr[31:0], "after every kind");
    check_value(0, addr_hi, 32'(first.addr[47:32]), "after every kind");
    check_value(0, spec_of("CNT_REQ"), 32'h0, "after refused requests only");

    // Read-only logs ignore writes
    write_reg(0, REG_REQERR_INFO, 32'h0);
    write_reg(0, REG_REQERR_ADDR_LO, 32'h0);
    write_reg(0, REG_REQERR_ADDR_HI, 32'hffff_ffff);
    check_value(0, info, logged, "after writes");
    check_value(0, addr_lo, first.addr[31:0], "after writes");
    check_value(0, addr_hi, 32'(first.addr[47:32]), "after writes");

    // Zeros and unstrobed ones clear nothing, each one clears its own bit
    write_reg(0, REG_REQERR_SEEN, 32'h0);
    check_value(0, seen, 32'h7f, "after writing zeros");
    write_strobed(0, REG_REQERR_SEEN, 32'hffff_ffff, 4'b1110);
    check_value(0, seen, 32'h7f, "after writing ones without lane 0");
    for (int kind = 0; kind < 7; kind++) begin
      bit [31:0] left;
      left = 32'h7f & ~((32'h2 << kind) - 1);
      write_reg(0, REG_REQERR_SEEN, 32'h1 << kind);
      check_value(0, seen, left, $sformatf("after clearing bit %0d", kind));
      expect_reg(0, REG_REQERR_INFO, 32'h8000_0000, left != 0 ? 32'h8000_0000 : 32'h0, $sformatf(
                 "REQERR_INFO valid after clearing bit %0d", kind));
    end

    // The next failure is logged again and sets REQ_ERR again: an offline
    // core of OFFLINE_HI
    write_reg(0, REG_IRQ_STATUS, 32'h1 << IRQ_REQ_ERR);
    check_value(0, spec_of("IRQ_STATUS"), 32'h0, "after clearing REQ_ERR");
    write_reg(0, REG_OFFLINE_HI, 32'h2);
    env.model.set_offline(0, 33, 1'b1);
    flit        = '0;
    flit.opcode = REQ_READ_UNIQUE;
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, 33, source);
    check_value(0, seen, 32'h1 << FIELD_OFFLINE, "after an offline error from core 33");
    check_value(0, info, info_of(FIELD_OFFLINE, flit, 33), "after an offline error from core 33");
    check_value(0, addr_lo, flit.addr[31:0], "after an offline error from core 33");
    write_reg(0, REG_OFFLINE_HI, 32'h0);
    env.model.set_offline(0, 33, 1'b0);
    check_value(0, spec_of("IRQ_STATUS"), 32'h1 << IRQ_REQ_ERR, "after the offline error");

    // REQ_ERR and the log are cleared apart
    write_reg(0, REG_IRQ_STATUS, 32'h1 << IRQ_REQ_ERR);
    check_value(0, info, info_of(FIELD_OFFLINE, flit, 33), "after clearing REQ_ERR alone");
    write_reg(0, REG_REQERR_SEEN, 32'h1 << FIELD_OFFLINE);
    expect_reg(0, REG_REQERR_INFO, 32'h8000_0000, 32'h0, "REQERR_INFO valid after the clear");

    // One more refusal leaves REQ_ERR set for the interrupt step
    flit        = '0;
    flit.opcode = req_op_e'(5'h1d);
    flit.addr   = mhn_addr::pa_of(line);
    refused(flit, 31, source);
    check_value(0, info, info_of(FIELD_OPCODE, flit, 31), "after an opcode error");
    check_value(0, spec_of("IRQ_STATUS"), 32'h1 << IRQ_REQ_ERR, "after the field checks");
  endtask

  // --------------------------------------------------------------------------
  // UNEXP_INFO and UNEXP_COUNT from flits that answer nothing
  // --------------------------------------------------------------------------

  task stray_comp_ack(int source, bit [7:0] txn);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    flit.src_id = node_id_t'(source);
    flit.txn_id = txn;
    flit.opcode = RSP_COMP_ACK;
    flit.dbid   = 8'd5;
    env.xbar.inject_rsp(0, flit);
    env.wait_cycles(50);
  endtask

  task stray_write_data(int source, bit [7:0] txn);
    dat_flit_t data;
    data        = '0;
    data.tgt_id = node_id_t'(HOME_NODE_BASE);
    data.src_id = node_id_t'(source);
    data.txn_id = txn;
    data.opcode = DAT_COPY_BACK_WR_DATA;
    data.dbid   = 8'd7;
    data.be     = '1;
    env.xbar.inject_dat(0, data);
    env.wait_cycles(50);
  endtask

  task unexpected_flits();
    reg_spec_t info;
    reg_spec_t count;
    bit [31:0] logged;
    info  = spec_of("UNEXP_INFO");
    count = spec_of("UNEXP_COUNT");
    write_reg(0, REG_UNEXP_COUNT, 32'h0);

    stray_comp_ack(12, 8'h5a);
    logged = 32'h8000_0000 | (32'(RSP_COMP_ACK) << 24) | (32'h5a << 16) | (32'd12 << 8);
    check_value(0, count, 32'd1, "after a stray CompAck");
    check_value(0, info, logged, "after a stray CompAck");

    stray_write_data(13, 8'h33);
    check_value(0, count, 32'd2, "after a stray CopyBackWrData");
    check_value(0, info, logged, "after a second stray flit");

    write_reg(0, REG_UNEXP_INFO, 32'h0);
    check_value(0, info, logged, "after a write");
    write_strobed(0, REG_UNEXP_COUNT, 32'h0, 4'h0);
    check_value(0, count, 32'd0, "after a write with no strobe");
    stray_comp_ack(14, 8'h21);
    check_value(0, count, 32'd1, "counting again after the clear");
    check_value(0, info, logged, "with its valid bit still set");
  endtask

  // --------------------------------------------------------------------------
  // WERR_ADDR_LO and WERR_ADDR_HI from writebacks that memory refuses
  // --------------------------------------------------------------------------

  task failed_writeback(int core, line_addr_t line, bit [1:0] bresp);
    mhn_core_req handle;
    make_owned(core, line, 1'b1);
    env.mems[0].write_error[line] = bresp;
    env.sb.lost_lines[line] = 1'b1;
    request(core, REQ_WRITE_BACK_FULL, line, handle);
    env.wait_quiet();
  endtask

  task write_error();
    line_addr_t first;
    line_addr_t second;
    bit [47:0] pa;
    bit [31:0] high;
    first  = fresh_line(0);
    second = fresh_line(0);
    failed_writeback(7, first, AXI_RESP_SLVERR);
    pa   = mhn_addr::pa_of(first);
    high = 32'h8000_0000 | (32'(AXI_RESP_SLVERR) << 16) | 32'(pa[47:32]);
    check_value(0, spec_of("WERR_ADDR_LO"), pa[31:0], "after a SLVERR");
    check_value(0, spec_of("WERR_ADDR_HI"), high, "after a SLVERR");

    // A second error while MEM_WERR is set is not logged
    failed_writeback(8, second, AXI_RESP_DECERR);
    check_value(0, spec_of("WERR_ADDR_LO"), pa[31:0], "after a second error");
    check_value(0, spec_of("WERR_ADDR_HI"), high, "after a second error");
    write_reg(0, REG_WERR_ADDR_LO, 32'h0);
    write_reg(0, REG_WERR_ADDR_HI, 32'h0);
    check_value(0, spec_of("WERR_ADDR_LO"), pa[31:0], "after writes");
    check_value(0, spec_of("WERR_ADDR_HI"), high, "after writes");
  endtask

  // --------------------------------------------------------------------------
  // ECC_LOG, RETIRE0 to RETIRE7 and RETIRE_OVF from nine uncorrectable ways
  // --------------------------------------------------------------------------

  int ecc_sets[$];

  task ecc_errors();
    mhn_core_req        handles[$];
    bit                 entered[int];
    bit          [31:0] value;
    bit          [31:0] first;
    empty_sets(RetireEntries + 1, ecc_sets);
    foreach (ecc_sets[index]) begin
      logic     [ROW_W-1:0] row;
      dir_row_t             raw;
      dir_access.read_row(0, ecc_sets[index], raw);
      row = ROW_W'(raw);
      row[15*ENTRY_W+2] = ~row[15*ENTRY_W+2];
      row[15*ENTRY_W+5] = ~row[15*ENTRY_W+5];
      dir_access.write_row(0, ecc_sets[index], dir_row_t'(row));
    end
    foreach (ecc_sets[index]) begin
      handles.push_back(env.cores[20+index].queue_request(
                        REQ_READ_SHARED, fresh_line(0, ecc_sets[index])));
    end
    wait_all(handles);
    env.wait_quiet();

    check_value(0, spec_of("IRQ_STATUS"), 32'h1f, "after nine uncorrectable ways");
    read_defined(0, spec_of("RETIRE0"), first);
    for (int entry = 0; entry < RetireEntries; entry++) begin
      reg_spec_t spec;
      spec = spec_of($sformatf("RETIRE%0d", entry));
      read_defined(0, spec, value);
      checks++;
      if (!value[31] || value[3:0] != 4'd15 || !(int'(value[16+:SET_W]) inside {ecc_sets}) ||
          entered.exists(
              int'(value[16+:SET_W])
          )) begin
        mhn_log::error($sformatf("RETIRE%0d reads %08h after nine errors", entry, value));
      end
      entered[int'(value[16+:SET_W])] = 1'b1;
    end
    check_value(0, spec_of("ECC_LOG"), first, "after nine errors, as the first retired way");
    write_reg(0, REG_ECC_LOG, 32'h0);
    write_reg(0, REG_RETIRE0, 32'h0);
    check_value(0, spec_of("ECC_LOG"), first, "after a write");
    check_value(0, spec_of("RETIRE0"), first, "after a write");
  endtask

  // --------------------------------------------------------------------------
  // PURGE_TARGET, CTRL.PURGE_START and STATUS, with the purge's effect
  // --------------------------------------------------------------------------

  task purge();
    line_addr_t         line;
    bit          [31:0] status;
    int unsigned        start;
    dir_row_t           row;
    mhn_core_req        handle;
    line = fresh_line(0);
    make_shared(line, '{Purged, Sharer});
    expect_state(line, $sformatf("SH2(%0d,%0d)", Purged, Sharer));
    env.cores[Purged].drop_line(line);
    write_reg(0, REG_PURGE_TARGET, Purged);

    // No start without the strobe of lane 0
    write_strobed(0, REG_CTRL, 32'h3, 4'b1110);
    check_value(0, spec_of("STATUS"), 32'h1, "after a start without lane 0");
    check_value(0, spec_of("CTRL"), 32'h1, "after a start without lane 0");

    // Start, then a refused start and a new target while busy
    write_reg(0, REG_CTRL, 32'h3);
    check_value(0, spec_of("STATUS"), 32'h3, "after a start");
    check_value(0, spec_of("CTRL"), 32'h1, "after a start");
    write_reg(0, REG_PURGE_TARGET, 9);
    write_reg(0, REG_CTRL, 32'h3);
    expect_reg(0, REG_IRQ_STATUS, 32'h1 << IRQ_PURGE_REFUSED, 32'h1 << IRQ_PURGE_REFUSED,
               "PURGE_REFUSED after a start while busy");
    write_reg(0, REG_STATUS, 32'h0);
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 20 * NUM_SETS) begin
        mhn_log::fatal($sformatf("purge busy after %0d cycles", 20 * NUM_SETS));
      end
    end while (status[1]);
    check_value(0, spec_of("STATUS"), 32'h5, "after the purge");
    check_value(0, spec_of("PURGE_TARGET"), 32'd9, "written during the purge");
    check_value(0, spec_of("IRQ_STATUS"), 32'h3f, "after the refused start");
    env.model.apply_purge(0, Purged);

    // The purged core is gone from the entry, the sharer stays
    dir_access.read_row(0, mhn_addr::set_of(line), row);
    for (int way = 0; way < NUM_WAYS; way++) begin
      mhn_dir_entry entry;
      if (row.ways[way].entry.fmt inside {FMT_INV, FMT_COARSE}) continue;
      entry = mhn_scoreboard::decode(row.ways[way].entry.fmt, row.ways[way].entry.sharers);
      if (entry.lists(Purged)) begin
        mhn_log::error($sformatf("way %0d %s lists the purged core", way, entry.str()));
      end
    end
    expect_state(line, $sformatf("SH1(%0d)", Sharer));
    request(Sharer + 1, REQ_READ_UNIQUE, line, handle);
    env.wait_quiet();
    mhn_log::info($sformatf("purge of core %0d took %0d cycles", Purged, mhn_log::cycle - start));
  endtask

  // --------------------------------------------------------------------------
  // IRQ_ENABLE and IRQ_STATUS at irq_err, the log valid bits and RETIRE_FREE
  // --------------------------------------------------------------------------

  task interrupts();
    reg_spec_t irq_status;
    bit [31:0] value;
    irq_status = spec_of("IRQ_STATUS");
    check_value(0, irq_status, IrqMask, "with every event seen");
    write_reg(0, REG_IRQ_ENABLE, 32'h0);
    expect_irq(0, 1'b0, "with no enable");
    for (int irq = 0; irq < IrqBits; irq++) begin
      write_reg(0, REG_IRQ_ENABLE, 32'h1 << irq);
      expect_irq(0, 1'b1, $sformatf("with enable bit %0d", irq));
    end
    write_reg(0, REG_IRQ_ENABLE, IrqMask);

    // Zeros, unstrobed ones and reserved bits clear nothing
    write_reg(0, REG_IRQ_STATUS, 32'h0);
    write_strobed(0, REG_IRQ_STATUS, 32'hffff_ffff, 4'b1110);
    write_reg(0, REG_IRQ_STATUS, ~IrqMask);
    check_value(0, irq_status, IrqMask, "after writes that clear nothing");

    // One bit at a time, with the log that belongs to it
    for (int irq = 0; irq < IrqBits; irq++) begin
      bit [31:0] left;
      left = IrqMask & ~((32'h2 << irq) - 1);
      write_then_read(0, REG_IRQ_STATUS, 32'h1 << irq, REG_IRQ_STATUS, value);
      if (value != left) begin
        mhn_log::error(
            $sformatf(
            "IRQ_STATUS reads %08h right after clearing bit %0d, expected %08h", value, irq, left));
      end
      check_value(0, irq_status, left, $sformatf("after clearing bit %0d", irq));
      expect_irq(0, left != 0, $sformatf("after clearing status bit %0d", irq));
      case (irq)
        IRQ_UNEXP: expect_reg(0, REG_UNEXP_INFO, 32'h8000_0000, 0, "UNEXP_INFO valid after clear");
        IRQ_MEM_WERR:
        expect_reg(0, REG_WERR_ADDR_HI, 32'h8000_0000, 0, "WERR_ADDR_HI valid after clear");
        IRQ_ECC_UNCORR: expect_reg(0, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG valid after clear");
        default: ;
      endcase
    end

    // A log takes the next event once its valid bit is clear, here a DAT flit
    stray_write_data(14, 8'h44);
    check_value(0, spec_of("UNEXP_INFO"),
                32'hc000_0000 | (32'(DAT_COPY_BACK_WR_DATA) << 24) | (32'h44 << 16) | (32'd14 << 8),
                "after stray write data once cleared");
    check_value(0, spec_of("UNEXP_COUNT"), 32'd2, "after a third stray flit");
    expect_irq(0, 1'b1, "after a new unexpected flit");
    write_reg(0, REG_IRQ_STATUS, 32'h1 << IRQ_UNEXP);
    expect_irq(0, 1'b0, "after the last clear");

    // The retire table outlives the interrupt bits and is freed one entry at a time
    for (int entry = 0; entry < RetireEntries; entry++) begin
      write_reg(0, REG_RETIRE_FREE, 32'h1 << entry);
      check_value(0, spec_of("RETIRE_FREE"), 32'h0, "after a write");
      for (int other = 0; other < RetireEntries; other++) begin
        expect_reg(0, REG_RETIRE0 + 12'(4 * other), 32'h8000_0000,
                   other > entry ? 32'h8000_0000 : 0, $sformatf(
                   "RETIRE%0d valid after freeing entry %0d", other, entry));
      end
    end
    check_value(0, irq_status, 32'h0, "after the retire table is freed");
    write_reg(0, REG_IRQ_ENABLE, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Counters by cause, TRK_HWM and the effect of CTRL.VIC_EN
  // --------------------------------------------------------------------------

  int unsigned handshakes_before;
  int unsigned retries_before;
  int unsigned refusals_before;
  int unsigned binv_before;

  task clear_counters();
    write_reg(0, REG_CNT_REQ, 32'h0);
    write_strobed(0, REG_CNT_RETRY, 32'hffff_ffff, 4'h0);
    write_reg(0, REG_CNT_BINV_OVF, 32'h1234_5678);
    write_reg(0, REG_CNT_BINV_OTHER, 32'h0);
    write_reg(0, REG_CNT_VIC_HIT, 32'h0);
    handshakes_before = env.req_accepted[0];
    retries_before    = env.retry_acks[0];
    refusals_before   = env.model.field_errors;
    binv_before       = env.model.binv_starts[0];
    for (int offset = REG_CNT_REQ; offset <= REG_CNT_VIC_HIT; offset += 4) begin
      expect_reg(0, 12'(offset), '1, 32'h0, "counter after a write");
    end
  endtask

  task expect_counts(int vic_hits, int overflow, int other, string when);
    int unsigned retries;
    int unsigned accepted;
    retries = env.retry_acks[0] - retries_before;
    accepted = env.req_accepted[0] - handshakes_before - retries -
        (env.model.field_errors - refusals_before);
    expect_reg(0, REG_CNT_REQ, '1, accepted, {"CNT_REQ ", when});
    expect_reg(0, REG_CNT_RETRY, '1, retries, {"CNT_RETRY ", when});
    expect_reg(0, REG_CNT_VIC_HIT, '1, vic_hits, {"CNT_VIC_HIT ", when});
    expect_reg(0, REG_CNT_BINV_OVF, '1, overflow, {"CNT_BINV_OVF ", when});
    expect_reg(0, REG_CNT_BINV_OTHER, '1, other, {"CNT_BINV_OTHER ", when});
    if (env.model.binv_starts[0] - binv_before != overflow + other) begin
      mhn_log::error($sformatf(
                     "%0d back-invalidations at the ports %s, expected %0d",
                     env.model.binv_starts[0] - binv_before,
                     when,
                     overflow + other
                     ));
    end
    checks += 5;
  endtask

  task trackers_full();
    mhn_core_req handles[$];
    int unsigned start;
    env.mems[0].hold_reads = 1'b1;
    for (int index = 0; index < NUM_TRK + 2; index++) begin
      handles.push_back(env.cores[index%NUM_CORES].queue_request(REQ_READ_SHARED, fresh_line(0)));
    end
    start = mhn_log::cycle;
    while (env.retry_acks[0] - retries_before < 2) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 5000) mhn_log::fatal("no RetryAck with every tracker held");
    end
    env.wait_cycles(100);
    expect_reg(0, REG_TRK_HWM, '1, NUM_TRK, "TRK_HWM with every tracker busy");
    expect_reg(0, REG_CNT_RETRY, '1, 2, "CNT_RETRY with every tracker busy");
    write_reg(0, REG_TRK_HWM, 32'h0);
    expect_reg(0, REG_TRK_HWM, '1, NUM_TRK, "TRK_HWM written with every tracker busy");
    env.mems[0].hold_reads = 1'b0;
    wait_all(handles);
    env.wait_quiet();
    expect_reg(0, REG_TRK_HWM, '1, NUM_TRK, "TRK_HWM after the trackers drained");
    write_strobed(0, REG_TRK_HWM, 32'h0, 4'h0);
    expect_reg(0, REG_TRK_HWM, '1, 32'h0, "TRK_HWM written while idle");
    expect_counts(0, 0, 0, "after every tracker was busy");
  endtask

  task counters();
    int          hit_set;
    int          inplace_set;
    int          sets        [$];
    line_addr_t  lines       [$];
    line_addr_t  victims     [$];
    mhn_core_req handle;
    clear_counters();
    trackers_full();
    empty_sets(3, sets);
    hit_set     = sets[0];
    inplace_set = sets[1];

    // A victim hit with VIC_EN set: sixteen lines fill the set, one more demotes
    own_lines(0, hit_set, 0, NUM_WAYS, 1'b0, lines);
    own_lines(0, hit_set, NUM_WAYS, 1, 1'b0, lines);
    victim_lines(0, hit_set, victims);
    if (victims.size() != 1) begin
      mhn_log::error($sformatf("%0d victim entries of set %0d, expected 1", victims.size(), hit_set
                     ));
    end else begin
      read_shared(free_reader(victims[0], 40), victims[0]);
    end
    env.wait_quiet();
    expect_counts(1, 0, 0, "after one victim hit");

    // The same with VIC_EN clear: the seventeenth line back-invalidates a way
    set_victim_enable(0, 1'b0);
    check_value(0, spec_of("CTRL"), 32'h0, "with VIC_EN cleared");
    lines.delete();
    own_lines(0, inplace_set, 20, NUM_WAYS, 1'b0, lines);
    own_lines(0, inplace_set, 20 + NUM_WAYS, 1, 1'b0, lines);
    env.wait_quiet();
    victim_lines(0, inplace_set, victims);
    if (victims.size() != 0) begin
      mhn_log::error($sformatf(
                     "%0d victim entries of set %0d with VIC_EN clear", victims.size(), inplace_set
                     ));
    end
    expect_counts(1, 0, 1, "after a miss into a full set with VIC_EN clear");
    set_victim_enable(0, 1'b1);

    if ($test$plusargs("overflow")) overflow_count(sets[2]);
    check_value(0, spec_of("STATUS"), 32'h5, "at the end, PURGE_DONE held since the purge");
  endtask

  // Enough demotions to take every victim entry and one more
  task overflow_count(int first_set);
    line_addr_t all     [$];
    line_addr_t lines   [$];
    int         valid;
    int         needed;
    int         set;
    int         core;
    int         next_set[$];
    victim_lines(0, -1, all);
    valid  = all.size();
    needed = NUM_VIC - valid + 1;
    set    = first_set;
    core   = 0;
    while (needed > 0) begin
      int extra;
      extra = needed > NUM_WAYS / 2 ? NUM_WAYS / 2 : needed;
      lines.delete();
      own_lines(0, set, core, NUM_WAYS, 1'b0, lines);
      core = (core + NUM_WAYS) % NUM_CORES;
      // The demotion that overflows goes alone, so only it can start a
      // back-invalidation
      if (extra == needed && extra > 1) begin
        own_lines(0, set, core, extra - 1, 1'b0, lines);
        core = (core + extra - 1) % NUM_CORES;
        env.wait_quiet();
        own_lines(0, set, core, 1, 1'b0, lines);
        core = (core + 1) % NUM_CORES;
      end else begin
        own_lines(0, set, core, extra, 1'b0, lines);
        core = (core + extra) % NUM_CORES;
      end
      env.wait_quiet();
      needed -= extra;
      empty_sets(1, next_set);
      set = next_set[0];
    end
    expect_counts(
        1, 1, 1, $sformatf(
        "after %0d demotions with %0d victim entries free", NUM_VIC - valid + 1, NUM_VIC - valid));
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  task run();
    boot();
    for (int slice = 0; slice < TB_SLICES; slice++) patterns(slice);
    mhn_log::info("access kinds, strobes and unmapped offsets done");
    field_checks();
    unexpected_flits();
    write_error();
    ecc_errors();
    mhn_log::info("logs done");
    purge();
    interrupts();
    mhn_log::info("purge and interrupts done");
    counters();
    checkpoint();
    env.finish($sformatf("%0d register checks", checks));
  endtask
endclass

// ----------------------------------------------------------------------------
// An access in the first cycle after reset, idle and in mid-traffic
// ----------------------------------------------------------------------------

class test_reg_first_cycle extends mhn_reg_test;
  localparam int PurgeTarget = 40;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task first_read(bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    after_release();
    read_reg(0, offset, value);
    if (value != expected) begin
      mhn_log::error($sformatf(
                     "%s: register %03h reads %08h in the first cycle after reset, expected %08h",
                     what,
                     offset,
                     value,
                     expected
                     ));
    end
  endtask

  // A purge start in the first cycle is refused, and nothing of the rows'
  // earlier contents reaches the logs (review finding R14)
  task first_purge_start(string what);
    after_release();
    write_reg(0, REG_CTRL, 32'h2);
    expect_reg(0, REG_CTRL, '1, 32'h0, {"CTRL after a first-cycle write, ", what});
    expect_reg(0, REG_STATUS, '1, 32'h0, {"STATUS after a first-cycle start, ", what});
    expect_reg(0, REG_IRQ_STATUS, '1, 32'h1 << IRQ_PURGE_REFUSED, {
               "IRQ_STATUS after a first-cycle start, ", what});
    env.wait_scrub();
    env.wait_cycles(50);
    expect_reg(0, REG_STATUS, '1, 32'h1, {"STATUS after the scrub, ", what});
    expect_reg(0, REG_IRQ_STATUS, '1, 32'h1 << IRQ_PURGE_REFUSED, {
               "IRQ_STATUS after the scrub, ", what});
    expect_reg(0, REG_ECC_LOG, '1, 32'h0, {"ECC_LOG after the scrub, ", what});
    for (int entry = 0; entry < RetireEntries; entry++) begin
      expect_reg(0, REG_RETIRE0 + 12'(4 * entry), '1, 32'h0, {"RETIRE after the scrub, ", what});
    end
    write_reg(0, REG_IRQ_STATUS, IrqMask);
    set_victim_enable(0, 1'b1);
  endtask

  // Registers away from their reset values, a log entry and a purge running
  task leave_reset_values();
    mhn_core_req handle;
    req_flit_t flit;
    bit [31:0] status;
    for (int core = 32; core < NUM_CORES; core++) env.model.set_offline(0, core, 1'b1);
    write_reg(0, REG_OFFLINE_HI, 32'hffff_ffff);
    write_reg(0, REG_IRQ_ENABLE, IrqMask);
    write_reg(0, REG_PURGE_TARGET, PurgeTarget);
    flit        = '0;
    flit.tgt_id = node_id_t'(HOME_NODE_BASE);
    flit.opcode = req_op_e'(5'h1e);
    flit.addr   = mhn_addr::pa_of(fresh_line(0));
    handle      = env.cores[50].issue_raw(flit);
    env.wait_done(handle);
    write_reg(0, REG_CTRL, 32'h2);
    read_reg(0, REG_STATUS, status);
    if (status[1:0] != 2'b11) mhn_log::error($sformatf("STATUS %08h before the reset", status));
    expect_reg(0, REG_IRQ_STATUS, '1, 32'h1 << IRQ_REQ_ERR, "IRQ_STATUS before the reset");
    if (env.vifs[0].irq_err !== 1'b1) mhn_log::error("irq_err low before the reset");
  endtask

  task traffic(int requests, int cycles);
    env.build_pool(env.cfg.pool_sets, env.cfg.pool_lines_per_set);
    env.start_random(requests);
    env.wait_cycles(cycles);
  endtask

  // Idle, the first reset is the one after power-up, which the random start
  // state of the _rand run makes a row of random contents
  task idle_resets();
    env.reset();
    first_purge_start("first reset");
    env.reset();
    first_read(REG_ID, ID_VALUE, "idle reset");
    expect_reset_values(0, 32'h0, "during the scrub");
    env.wait_scrub();
  endtask

  task run();
    if ($test$plusargs("idle")) begin
      idle_resets();
      env.finish("accesses in the first cycle after two idle resets");
      return;
    end
    boot();

    // Mid-traffic: every register back at reset, then a read and a write
    traffic(env.cfg.requests_per_core, 600);
    leave_reset_values();
    env.wait_cycles(200);
    env.reset();
    first_read(REG_CTRL, 32'h1, "reset in mid-traffic");
    expect_reset_values(0, 32'h0, "after a reset in mid-traffic, during the scrub");
    env.wait_cycles(2);
    @(negedge env.vifs[0].clk);
    if (env.vifs[0].irq_err !== 1'b0) mhn_log::error("irq_err high after a reset in mid-traffic");
    env.wait_scrub();
    expect_reset_values(0, 32'h1, "after a reset in mid-traffic and the scrub");

    traffic(env.cfg.requests_per_core, 900);
    env.reset();
    first_purge_start("reset in mid-traffic");

    // The slice still serves requests
    traffic(8, 0);
    env.wait_quiet();
    checkpoint();
    env.finish("accesses in the first cycle after two resets in mid-traffic");
  endtask
endclass

// ----------------------------------------------------------------------------
// Accesses that wait for PREADY after a release between clock edges
// ----------------------------------------------------------------------------

class test_reg_reset_wait extends mhn_reg_test;
  localparam bit [31:0] PurgeTarget = 32'h2b;
  localparam bit [31:0] IrqEnable = 32'h15;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // The logic leaves reset at the second rising edge after the release, so
  // the third and fourth close the first and second cycles after reset. The
  // readies of RSP in, DAT in and R rise with PREADY, as no traffic runs.
  task watch_readies(string what);
    logic [3:0] ready[4];
    string      names[4] = '{"PREADY", "rsp_in_ready", "dat_in_ready", "RREADY"};
    for (int rise = 0; rise < 4; rise++) begin
      @(posedge env.vifs[0].clk);
      ready[0] = {ready[0][2:0], env.vifs[0].pready};
      ready[1] = {ready[1][2:0], env.vifs[0].rsp_in_ready};
      ready[2] = {ready[2][2:0], env.vifs[0].dat_in_ready};
      ready[3] = {ready[3][2:0], env.vifs[0].rready};
    end
    foreach (ready[output_index]) begin
      if (ready[output_index] !== 4'b0001) begin
        mhn_log::error($sformatf(
                       "%s: %s at the first four rising edges after the release is %b, expected 0001",
                       what, names[output_index], ready[output_index]));
      end
    end
  endtask

  // The reset task releases rst_n at a falling edge, the only point between
  // rising edges at the time precision of the testbench. The setup phase is
  // in the cycle after the first rising edge with rst_n high, so the access
  // phase is the first cycle after reset.
  task after_first_edge(bit write, bit [11:0] offset, bit [31:0] data, string what,
                        output bit [31:0] rdata);
    env.reset();
    fork
      watch_readies(what);
      begin
        @(posedge env.vifs[0].clk);
        @(negedge env.vifs[0].clk);
        timed_access(write, offset, data, 1, what, rdata);
      end
    join
  endtask

  // Setup phase in the cycle of the release, driven once rst_n is high
  task in_release_cycle(bit write, bit [11:0] offset, bit [31:0] data, string what,
                        output bit [31:0] rdata);
    env.reset();
    if (env.vifs[0].rst_n !== 1'b1) mhn_log::fatal("rst_n not released by the reset task");
    fork
      watch_readies(what);
      timed_access(write, offset, data, 2, what, rdata);
    join
  endtask

  task timed_access(bit write, bit [11:0] offset, bit [31:0] data, int waits, string what,
                    output bit [31:0] rdata);
    bit slverr;
    int waited;
    env.apbs[0].access(write, offset, data, rdata, slverr, waited);
    if (waited != waits) begin
      mhn_log::error($sformatf("%s: %0d wait states at %03h, expected %0d", what, waited, offset,
                               waits));
    end
    if (slverr !== 1'b0) mhn_log::error($sformatf("%s: PSLVERR at %03h", what, offset));
  endtask

  task expect_id(bit [31:0] value, string what);
    if (value !== ID_VALUE) begin
      mhn_log::error($sformatf("%s: ID reads %08h, expected %08h", what, value, ID_VALUE));
    end
  endtask

  task run();
    bit [31:0] value;

    // Reads of ID
    after_first_edge(1'b0, REG_ID, '0, "read, setup after the first edge", value);
    expect_id(value, "read, setup after the first edge");
    in_release_cycle(1'b0, REG_ID, '0, "read, setup in the release cycle", value);
    expect_id(value, "read, setup in the release cycle");

    // Writes that wait the same way, read back
    after_first_edge(1'b1, REG_PURGE_TARGET, PurgeTarget, "write, setup after the first edge",
                     value);
    expect_reg(0, REG_PURGE_TARGET, '1, PurgeTarget, "PURGE_TARGET written in the first cycle");
    in_release_cycle(1'b1, REG_IRQ_ENABLE, IrqEnable, "write, setup in the release cycle", value);
    expect_reg(0, REG_IRQ_ENABLE, '1, IrqEnable, "IRQ_ENABLE written before the first cycle");

    env.wait_scrub();
    checkpoint();
    env.finish("accesses waiting for PREADY after four releases between clock edges");
  endtask
endclass

// ----------------------------------------------------------------------------
// Every definition of the C header against the specification and the RTL
// ----------------------------------------------------------------------------

class test_reg_header_fields extends mhn_reg_test;

  bit    [31:0] offsets[string];
  bit    [31:0] resets[string];
  string        access[string];
  bit    [31:0] access_codes[string];
  bit    [31:0] shifts[string];
  bit    [31:0] masks[string];
  bit    [31:0] kinds[string];
  bit    [31:0] retire_base;
  bit    [31:0] retire_step;
  bit    [31:0] retire_count;
  int           definitions;

  function new(mhn_env env);
    super.new(env);
  endfunction

  static function bit ends_with(string text, string suffix);
    if (text.len() < suffix.len()) return 1'b0;
    return text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  static function bit starts_with(string text, string prefix);
    if (text.len() < prefix.len()) return 1'b0;
    return text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  static function string strip(string text, string prefix, string suffix);
    return text.substr(prefix.len(), text.len() - suffix.len() - 1);
  endfunction

  // Every #define is sorted into one table, and any other one fails the test
  task read_header(string path);
    int           file;
    string        text;
    string        symbol;
    string        word;
    bit    [31:0] value;
    file = $fopen(path, "r");
    if (file == 0) mhn_log::fatal($sformatf("header %s cannot be opened", path));
    while ($fgets(
        text, file
    ) > 0) begin
      if (!starts_with(text, "#define")) continue;
      definitions++;
      if ($sscanf(text, "#define %s %s", symbol, word) != 2) begin
        if ($sscanf(text, "#define %s", symbol) == 1 && symbol == "MHN_REGS_H") continue;
        mhn_log::error($sformatf("header: cannot read '%s'", text));
        continue;
      end
      if (symbol == "MHN_RETIRE_OFFSET(index)") begin
        if ($sscanf(
                text, "#define %s (0x%hu + %du * (index))", symbol, retire_base, retire_step
            ) != 3) begin
          mhn_log::error($sformatf("header: cannot read '%s'", text));
        end
      end else if (ends_with(symbol, "_ACCESS")) begin
        access[strip(symbol, "MHN_", "_ACCESS")] = word;
      end else if ($sscanf(word, "0x%hu", value) == 1 || $sscanf(word, "%du", value) == 1) begin
        if (ends_with(symbol, "_OFFSET")) offsets[strip(symbol, "MHN_", "_OFFSET")] = value;
        else if (ends_with(symbol, "_RESET")) resets[strip(symbol, "MHN_", "_RESET")] = value;
        else if (ends_with(symbol, "_SHIFT")) shifts[strip(symbol, "MHN_", "_SHIFT")] = value;
        else if (ends_with(symbol, "_MASK")) masks[strip(symbol, "MHN_", "_MASK")] = value;
        else if (starts_with(symbol, "MHN_REQERR_KIND_"))
          kinds[strip(symbol, "MHN_REQERR_KIND_", "")] = value;
        else if (starts_with(symbol, "MHN_ACCESS_"))
          access_codes[strip(symbol, "MHN_ACCESS_", "")] = value;
        else if (symbol == "MHN_NUM_RETIRE") retire_count = value;
        else mhn_log::error($sformatf("header: unknown definition %s", symbol));
      end else begin
        mhn_log::error($sformatf("header: cannot read '%s'", text));
      end
    end
    $fclose(file);
  endtask

  static function string kind_name(reg_access_e kind);
    case (kind)
      ACCESS_RO: return "RO";
      ACCESS_RW: return "RW";
      ACCESS_W1C: return "W1C";
      ACCESS_WO: return "WO";
      ACCESS_CLR: return "CLR";
      default: return "CNT";
    endcase
  endfunction

  // Field prefix of a register: shared by the interrupt and retire registers
  static function string prefix_of(string name);
    if (name inside {"IRQ_STATUS", "IRQ_ENABLE"}) return "IRQ";
    if (starts_with(name, "RETIRE") && name != "RETIRE_FREE") return "RETIRE";
    return name;
  endfunction

  // The union of the header's field masks of one prefix
  function bit [31:0] header_fields(string prefix, output int count);
    bit [31:0] fields;
    fields = 0;
    count  = 0;
    foreach (masks[name]) begin
      string field;
      if (!starts_with(name, {prefix, "_"})) continue;
      field = strip(name, {prefix, "_"}, "");
      // RETIRE_FREE shares the RETIRE prefix
      if (prefix == "RETIRE" && starts_with(field, "FREE_")) continue;
      if (!shifts.exists(name))
        mhn_log::error($sformatf("header: %s has a mask and no shift", name));
      else if (masks[name] >> shifts[name] == 0 || masks[name][shifts[name]] != 1'b1) begin
        mhn_log::error(
            $sformatf(
            "header: %s mask %08h does not start at its shift %0d", name, masks[name], shifts[name]
            ));
      end
      fields |= masks[name];
      count++;
    end
    return fields;
  endfunction

  task check_against_spec(reg_spec_t map[$]);
    bit [31:0] product_set_way;
    bit        seen_offsets    [string];
    product_set_way = 32'h87ff_000f;
    foreach (map[index]) begin
      string        name;
      bit    [31:0] defined;
      bit    [31:0] fields;
      int           count;
      name = map[index].name;
      seen_offsets[name] = 1'b1;
      if (!offsets.exists(name)) mhn_log::error($sformatf("header: no offset of %s", name));
      else if (offsets[name] != 32'(map[index].offset)) begin
        mhn_log::error(
            $sformatf(
            "header: %s at %03h, specification %03h", name, offsets[name], map[index].offset));
      end
      if (name != "STRAPS") begin
        if (!resets.exists(name)) mhn_log::error($sformatf("header: no reset value of %s", name));
        else if (resets[name] != map[index].reset) begin
          mhn_log::error(
              $sformatf(
              "header: %s resets to %08h, specification %08h", name, resets[name], map[index].reset
              ));
        end
      end else if (resets.exists(name)) begin
        mhn_log::error("header: STRAPS has a fixed reset value, but it follows the pins");
      end
      if (!access.exists(name)) mhn_log::error($sformatf("header: no access kind of %s", name));
      else if (access[name] != {"MHN_ACCESS_", kind_name(map[index].access)}) begin
        mhn_log::error(
            $sformatf(
            "header: %s is %s, specification %s", name, access[name], kind_name(map[index].access)
            ));
      end

      // The product build's set field is 11 bits wide
      defined = map[index].defined;
      if (defined == set_way_mask()) defined = product_set_way;
      if (name == "RETIRE_FREE") defined = 32'hff;
      fields = header_fields(prefix_of(name), count);
      if (count != 0 && fields != defined && name != "CTRL") begin
        mhn_log::error($sformatf(
                       "header: fields of %s cover %08h, specification %08h", name, fields, defined
                       ));
      end
      if (name == "CTRL" && fields != 32'h7) begin
        mhn_log::error($sformatf("header: fields of CTRL cover %08h", fields));
      end
    end
    foreach (offsets[name]) begin
      if (!seen_offsets.exists(name)) begin
        mhn_log::error($sformatf("header: offset of %s, which the specification does not map", name
                       ));
      end
    end

    // Named fields of the specification
    if (masks["CTRL_VIC_EN"] != 32'h1 || masks["CTRL_PURGE_START"] != 32'h2 ||
        masks["CTRL_STASH_EN"] != 32'h4) begin
      mhn_log::error("header: CTRL fields are not VIC_EN at 0, PURGE_START at 1 and STASH_EN at 2");
    end
    if (masks["STATUS_SCRUB_DONE"] != 32'h1 || masks["STATUS_PURGE_BUSY"] != 32'h2 ||
        masks["STATUS_PURGE_DONE"] != 32'h4) begin
      mhn_log::error("header: STATUS fields differ from the specification");
    end
    if (masks["IRQ_REQ_ERR"] != 32'h1 << IRQ_REQ_ERR || masks["IRQ_UNEXP"] != 32'h1 << IRQ_UNEXP ||
        masks["IRQ_MEM_WERR"] != 32'h1 << IRQ_MEM_WERR ||
        masks["IRQ_ECC_UNCORR"] != 32'h1 << IRQ_ECC_UNCORR ||
        masks["IRQ_RETIRE_OVF"] != 32'h1 << IRQ_RETIRE_OVF ||
        masks["IRQ_PURGE_REFUSED"] != 32'h1 << IRQ_PURGE_REFUSED) begin
      mhn_log::error("header: IRQ fields differ from the specification");
    end
    if (masks["REQERR_INFO_KIND"] != 32'h7 || masks["REQERR_INFO_SOURCE"] != 32'h7f00 ||
        masks["REQERR_INFO_OPCODE"] != 32'h1f_0000 || masks["REQERR_INFO_VALID"] != 32'h8000_0000 ||
        masks["REQERR_SEEN_KINDS"] != 32'h7f || masks["REQERR_ADDR_HI_ADDR"] != 32'hffff) begin
      mhn_log::error("header: REQERR fields differ from the specification");
    end
    if (masks["UNEXP_INFO_SOURCE"] != 32'h7f00 || masks["UNEXP_INFO_TXN_ID"] != 32'hff_0000 ||
        masks["UNEXP_INFO_OPCODE"] != 32'h0f00_0000 || masks["UNEXP_INFO_IS_DAT"] != 32'h4000_0000 ||
        masks["UNEXP_INFO_VALID"] != 32'h8000_0000) begin
      mhn_log::error("header: UNEXP_INFO fields differ from the specification");
    end
    if (masks["WERR_ADDR_HI_ADDR"] != 32'hffff || masks["WERR_ADDR_HI_BRESP"] != 32'h3_0000 ||
        masks["WERR_ADDR_HI_VALID"] != 32'h8000_0000) begin
      mhn_log::error("header: WERR_ADDR_HI fields differ from the specification");
    end
    if (masks["RETIRE_FREE_ENTRIES"] != 32'hff || masks["TRK_HWM_PEAK"] != 32'h7f ||
        masks["PURGE_TARGET_CORE"] != 32'h3f || masks["STRAPS_SLICE"] != 32'h1f ||
        masks["STRAPS_NODE_ID"] != 32'h7f00) begin
      mhn_log::error("header: RETIRE_FREE, TRK_HWM, PURGE_TARGET or STRAPS fields differ");
    end

    // Field-check codes of section 9.1
    if (kinds.size() != 7 || kinds["OPCODE"] != FIELD_OPCODE || kinds["CLASS"] != FIELD_CLASS ||
        kinds["SOURCE"] != FIELD_SOURCE || kinds["ADDRESS"] != FIELD_ADDRESS ||
        kinds["ATOMIC"] != FIELD_ATOMIC || kinds["CREDIT"] != FIELD_CREDIT ||
        kinds["OFFLINE"] != FIELD_OFFLINE) begin
      mhn_log::error("header: field-check kinds differ from the specification");
    end
    if (retire_count != RetireEntries || retire_base != 32'h080 || retire_step != 4) begin
      mhn_log::error(
          $sformatf(
          "header: retire table of %0d at %03h step %0d", retire_count, retire_base, retire_step));
    end
    if (access_codes.size() != 6) begin
      mhn_log::error($sformatf("header: %0d access kinds", access_codes.size()));
    end
  endtask

  // The header's offsets, resets, access kinds and RW fields at the ports
  // Read while the scrub runs, so that STATUS still holds its reset value
  task check_resets_at_rtl();
    foreach (offsets[name]) begin
      bit [31:0] value;
      bit [31:0] expected;
      read_reg(0, 12'(offsets[name]), value);
      expected = resets.exists(name) ? resets[name] : 32'h0;
      if (name == "STRAPS") expected = {17'h0, 7'(HOME_NODE_BASE), 8'h0};
      if (value != expected) begin
        mhn_log::error(
            $sformatf(
            "header: %s at %03h reads %08h, header %08h", name, offsets[name], value, expected));
      end
    end
    if (env.req_open_seen[0])
      mhn_log::error("header: the scrub ended before the reset values were read");
  endtask

  task check_against_rtl();
    foreach (offsets[name]) begin
      bit [31:0] value;
      bit [31:0] expected;
      bit [31:0] fields;
      int        count;
      read_reg(0, 12'(offsets[name]), value);
      expected = value;
      if (!access.exists(name) || name == "CTRL") continue;
      fields = header_fields(prefix_of(name), count);
      if (count == 0) fields = 32'hffff_ffff;
      write_reg(0, 12'(offsets[name]), 32'hffff_ffff);
      case (access[name])
        "MHN_ACCESS_RW": expected = fields;
        "MHN_ACCESS_WO", "MHN_ACCESS_CLR", "MHN_ACCESS_CNT": expected = 0;
        default: ;
      endcase
      expect_reg(0, 12'(offsets[name]), '1, expected, {
                 "header: ", name, " after ones, as ", access[name]});
      if (resets.exists(name)) write_reg(0, 12'(offsets[name]), resets[name]);
    end

    // CTRL with the purge start left out
    write_reg(0, REG_CTRL, ~masks["CTRL_PURGE_START"]);
    expect_reg(0, REG_CTRL, '1, masks["CTRL_VIC_EN"] | masks["CTRL_STASH_EN"],
               "header: CTRL after ones but PURGE_START");
    write_reg(0, REG_CTRL, resets["CTRL"]);
  endtask

  task run();
    string     path;
    reg_spec_t map  [$];
    if (!$value$plusargs("header=%s", path)) mhn_log::fatal("no +header=PATH given");
    read_header(path);
    spec_map(0, map);
    check_against_spec(map);
    env.reset();
    after_release();
    check_resets_at_rtl();
    env.wait_scrub();
    check_against_rtl();
    env.finish($sformatf(
               "%0d header definitions, %0d registers at the ports", definitions, offsets.size()));
  endtask
endclass

function automatic mhn_test mhn_reg_test_create(string name, mhn_env env);
  test_reg_readback      readback_test;
  test_reg_first_cycle   first_cycle_test;
  test_reg_header_fields header_fields_test;
  test_reg_reset_wait    reset_wait_test;
  case (name)
    "reg_readback": begin
      readback_test = new(env);
      return readback_test;
    end
    "reg_first_cycle": begin
      first_cycle_test = new(env);
      return first_cycle_test;
    end
    "reg_header_fields": begin
      header_fields_test = new(env);
      return header_fields_test;
    end
    "reg_reset_wait": begin
      reset_wait_test = new(env);
      return reset_wait_test;
    end
    default: return mhn_ack_test_create(name, env);
  endcase
endfunction
