// ============================================================================
// mhn_tests_amo.svh  Atomics, directory errors, purge and registers
// ============================================================================

localparam bit [11:0] REG_ECC_LOG = 12'h050;
localparam bit [11:0] REG_RETIRE_FREE = 12'h054;
localparam bit [11:0] REG_RETIRE0 = 12'h080;

localparam int IRQ_ECC_UNCORR = 3;
localparam int IRQ_RETIRE_OVF = 4;

// ----------------------------------------------------------------------------
// Common steps of the atomic tests
// ----------------------------------------------------------------------------

class mhn_amo_test extends mhn_test;

  int atomics;

  function new(mhn_env env);
    super.new(env);
  endfunction

  static function amo_value_t edge_value(int kind, int bytes);
    amo_value_t mask;
    mask = mhn_amo_ref::mask_of(bytes);
    case (kind)
      0: return '0;
      1: return 1;
      2: return mask >> 1;
      3: return (mask >> 1) + 1;
      4: return mask;
      default: return {$urandom(), $urandom(), $urandom(), $urandom()} & mask;
    endcase
  endfunction

  // One atomic from an I/O requester, waited for
  task io_atomic(int index, amo_desc_t amo, line_addr_t line, output mhn_io_req handle);
    handle = env.ios[index].queue_atomic(amo, line);
    env.wait_io_done(handle);
    atomics++;
    if (handle.err != ERR_OK) begin
      mhn_log::error(
          $sformatf(
          "%s on %s ended with %s", mhn_amo_ref::str(amo), mhn_addr::str(line), handle.err.name()));
    end
  endtask

  // Sets the addressed bytes with Swaps, then runs the atomic. A Swap has at
  // most 8 bytes, so 16 bytes take two.
  task atomic_from(int index, amo_desc_t amo, line_addr_t line, amo_value_t old);
    amo_desc_t swap;
    mhn_io_req handle;
    swap        = amo;
    swap.opcode = REQ_ATOMIC_SWAP;
    swap.size   = amo.size > 3 ? 3 : amo.size;
    for (int part = 0; part < (amo.size > 3 ? 2 : 1); part++) begin
      swap.offset  = amo.offset + 8 * part;
      swap.operand = old >> (64 * part);
      io_atomic(index, swap, line, handle);
    end
    io_atomic(index, amo, line, handle);
  endtask

  // Seventeen shared lines in one set, so one of them is in the victim
  // directory
  task fill_set(int slice, int set, int first_core, output line_addr_t lines[$]);
    lines.delete();
    for (int index = 0; index < NUM_WAYS + 1; index++) begin
      lines.push_back(fresh_line(slice, set));
      make_shared(lines[index], '{first_core, first_core + 1});
    end
  endtask

  static function amo_desc_t describe(req_op_e opcode, amo_op_e amo_op, int size, int offset,
                                      amo_value_t operand, amo_value_t swap = '0);
    amo_desc_t amo;
    amo.opcode  = opcode;
    amo.amo_op  = amo_op;
    amo.size    = size;
    amo.offset  = offset;
    amo.operand = operand;
    amo.swap    = swap;
    return amo;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Every operation, size and alignment, with edges and both line sources
// ----------------------------------------------------------------------------

class test_amo_all_ops extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    int         edge_pairs[3][2] = '{'{2, 3}, '{3, 2}, '{4, 1}};
    line_addr_t line;
    int         step;
    boot();
    step = 0;

    // Load and Store with every operation, at every size and several offsets
    foreach (edge_pairs[pair]) begin
      for (int size = 0; size <= 3; size++) begin
        for (int op = 0; op < 8; op++) begin
          for (int kind = 0; kind < 2; kind++) begin
            req_op_e   opcode;
            amo_desc_t amo;
            int        bytes;
            int        offset;
            opcode = kind == 0 ? REQ_ATOMIC_LOAD : REQ_ATOMIC_STORE;
            bytes  = mhn_amo_ref::bytes_of(size);
            offset = (step * 7 * bytes) % 64 & ~(bytes - 1);
            step++;
            // A fresh line for every fourth atomic keeps memory as the source
            if (step % 4 == 1) line = fresh_line($urandom_range(1, 0));
            amo = describe(opcode, amo_op_e'(op), size, offset,
                           edge_value(edge_pairs[pair][1], bytes));
            atomic_from(step % 8, amo, line, edge_value(edge_pairs[pair][0], bytes));
          end
        end
      end
    end

    // Swap and CompareSwap, match and mismatch, at every size
    for (int size = 0; size <= 4; size++) begin
      int bytes;
      bytes = mhn_amo_ref::bytes_of(size);
      for (int offset = 0; offset < 64; offset += bytes * (size < 2 ? 5 : 1)) begin
        amo_value_t old;
        amo_value_t other;
        line  = fresh_line($urandom_range(1, 0));
        old   = edge_value(5, bytes);
        other = old ^ (amo_value_t'(1) << $urandom_range(bytes * 8 - 1, 0));
        if (size <= 3)
          atomic_from(1, describe(REQ_ATOMIC_SWAP, AMO_ADD, size, offset, edge_value(5, bytes)),
                      line, old);
        if (size >= 1) begin
          atomic_from(2, describe(
                      REQ_ATOMIC_COMPARE, AMO_ADD, size, offset, old, edge_value(5, bytes)), line,
                      old);
          atomic_from(3, describe(
                      REQ_ATOMIC_COMPARE, AMO_ADD, size, offset, other, edge_value(5, bytes)), line,
                      old);
        end
      end
    end

    // The old line from a dirty owner, a clean owner and sharers
    for (int size = 0; size <= 4; size++) begin
      amo_desc_t amo;
      mhn_io_req handle;
      int        bytes;
      bytes = mhn_amo_ref::bytes_of(size);
      amo = size == 4 ? describe(REQ_ATOMIC_COMPARE, AMO_ADD, 4, 16, edge_value(5, 16)) :
          describe(REQ_ATOMIC_LOAD, amo_op_e'(size * 2), size, 64 - bytes, edge_value(5, bytes));

      line = fresh_line(0);
      make_owned(10 + size, line, 1'b1);
      io_atomic(0, amo, line, handle);
      expect_state(line, "INV");

      line = fresh_line(1);
      make_owned(20 + size, line, 1'b0);
      io_atomic(1, amo, line, handle);
      expect_state(line, "INV");

      line = fresh_line(0);
      make_shared(line, '{30, 31 + size});
      io_atomic(2, amo, line, handle);
      expect_state(line, "INV");
    end

    // Lines in the set and in the victim directory
    begin
      line_addr_t filled [$];
      mhn_io_req  handle;
      fill_set(1, 900, 50, filled);
      foreach (filled[index]) begin
        io_atomic(index % NUM_IO, describe(
                  REQ_ATOMIC_LOAD, AMO_UMAX, 2, (4 * index) % 64, edge_value(5, 4)), filled[index],
                  handle);
        expect_state(filled[index], "INV");
      end
    end

    checkpoint();
    env.finish($sformatf("%0d atomics, %0d checked by the model", atomics, env.model.atomics_checked
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Illegal sizes and misaligned addresses of every atomic opcode
// ----------------------------------------------------------------------------

class test_amo_illegal extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e opcodes[4];
    int      cases;
    boot();
    opcodes = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    foreach (opcodes[index]) begin
      for (int size = 0; size < 8; size++) begin
        for (int offset = 0; offset < 64; offset++) begin
          req_flit_t flit;
          mhn_io_req handle;
          line_addr_t line;
          bit [31:0] seen;
          if (mhn_amo_ref::legal(opcodes[index], size, offset)) continue;
          // Each illegal size twice, and the misalignments of a legal size below 16
          if (size > 4 ? offset > 1 : offset >= 16) continue;
          line        = fresh_line(0);
          flit        = '0;
          flit.tgt_id = node_id_t'(HOME_NODE_BASE);
          flit.opcode = opcodes[index];
          flit.addr   = mhn_addr::pa_of(line) | 48'(offset);
          flit.size   = 3'(size);
          flit.amo_op = amo_op_e'(3'(offset));
          handle      = env.ios[index].issue_raw(flit);
          env.wait_io_done(handle);
          cases++;
          if (handle.err != ERR_NDERR) begin
            mhn_log::error($sformatf(
                           "%s size %0d offset %0d answered with %s, expected NDERR",
                           opcodes[index].name(),
                           size,
                           offset,
                           handle.err.name()
                           ));
          end
          read_reg(0, REG_REQERR_SEEN, seen);
          if (seen != 32'(1 << FIELD_ATOMIC)) begin
            mhn_log::error($sformatf(
                           "%s size %0d offset %0d: REQERR_SEEN %08h, expected only the atomic kind",
                           opcodes[index].name(),
                           size,
                           offset,
                           seen
                           ));
          end
          write_reg(0, REG_REQERR_SEEN, '1);
          write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_REQ_ERR));
        end
      end
    end
    expect_reg(0, REG_CNT_REQ, '1, 0, "CNT_REQ after refused atomics");
    env.finish($sformatf("%0d illegal atomics refused", cases));
  endtask
endclass

// ----------------------------------------------------------------------------
// Memory read and write errors on atomics
// ----------------------------------------------------------------------------

class test_amo_mem_err extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    req_op_e opcodes[4];
    bit [1:0] kinds[2];
    boot();
    opcodes = '{REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    kinds   = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};
    foreach (opcodes[index]) begin
      foreach (kinds[kind]) begin
        amo_desc_t  amo;
        mhn_io_req  handle;
        line_addr_t line;
        resp_err_e  expected;
        expected = kinds[kind] == AXI_RESP_SLVERR ? ERR_DERR : ERR_NDERR;
        amo = describe(
            opcodes[index],
            AMO_ADD,
            opcodes[index] == REQ_ATOMIC_COMPARE ? 2 : 3,
            8 * kind,
            edge_value(
                5, 8)
        );

        // Read error: aborted, memory not written
        line = fresh_line(0);
        env.mems[0].read_error[line] = kinds[kind];
        env.model.read_error[line] = kinds[kind];
        handle = env.ios[index].queue_atomic(amo, line);
        env.wait_io_done(handle);
        if (handle.err != expected) begin
          mhn_log::error($sformatf(
                         "%s with a read %s ended with %s",
                         mhn_amo_ref::str(
                             amo
                         ),
                         expected.name(),
                         handle.err.name()
                         ));
        end
        if (env.mems[0].writes_of(line) != 0) begin
          mhn_log::error($sformatf("%s wrote memory after a read error", mhn_amo_ref::str(amo)));
        end
        expect_state(line, "INV");

        // Write error: in the final response
        line = fresh_line(1);
        env.mems[1].write_error[line] = kinds[kind];
        handle = env.ios[4+index].queue_atomic(amo, line);
        env.wait_io_done(handle);
        if (handle.err != expected) begin
          mhn_log::error($sformatf(
                         "%s with a write %s ended with %s",
                         mhn_amo_ref::str(
                             amo
                         ),
                         expected.name(),
                         handle.err.name()
                         ));
        end
      end
    end
    checkpoint();
    env.finish($sformatf("%0d atomics with memory errors", env.model.atomics_checked));
  endtask
endclass

// ----------------------------------------------------------------------------
// Register map: reset values, access kinds and strobes through APB
// ----------------------------------------------------------------------------

typedef struct {
  bit [11:0] offset;
  string     name;
  bit [31:0] reset;
  bit [31:0] writable;
} reg_desc_t;

class test_reg_map extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  function void describe_map(int slice, ref reg_desc_t map[$]);
    bit [31:0] straps;
    straps = {17'h0, 7'(HOME_NODE_BASE + slice), 3'h0, 5'(slice)};
    map = '{
        '{REG_ID, "ID", ID_VALUE, 32'h0},
        '{REG_STRAPS, "STRAPS", straps, 32'h0},
        '{REG_CTRL, "CTRL", 32'h1, 32'h5},
        '{REG_STATUS, "STATUS", 32'h1, 32'h0},
        '{REG_IRQ_STATUS, "IRQ_STATUS", 32'h0, 32'h0},
        '{REG_IRQ_ENABLE, "IRQ_ENABLE", 32'h0, 32'h3f},
        '{REG_OFFLINE_LO, "OFFLINE_LO", 32'h0, 32'hffff_ffff},
        '{REG_OFFLINE_HI, "OFFLINE_HI", 32'h0, 32'hffff_ffff},
        '{REG_PURGE_TARGET, "PURGE_TARGET", 32'h0, 32'h3f},
        '{REG_REQERR_SEEN, "REQERR_SEEN", 32'h0, 32'h0},
        '{REG_REQERR_INFO, "REQERR_INFO", 32'h0, 32'h0},
        '{REG_REQERR_ADDR_LO, "REQERR_ADDR_LO", 32'h0, 32'h0},
        '{REG_REQERR_ADDR_HI, "REQERR_ADDR_HI", 32'h0, 32'h0},
        '{REG_UNEXP_INFO, "UNEXP_INFO", 32'h0, 32'h0},
        '{REG_UNEXP_COUNT, "UNEXP_COUNT", 32'h0, 32'h0},
        '{REG_WERR_ADDR_LO, "WERR_ADDR_LO", 32'h0, 32'h0},
        '{REG_WERR_ADDR_HI, "WERR_ADDR_HI", 32'h0, 32'h0},
        '{REG_ECC_LOG, "ECC_LOG", 32'h0, 32'h0},
        '{REG_RETIRE_FREE, "RETIRE_FREE", 32'h0, 32'h0},
        '{REG_CNT_REQ, "CNT_REQ", 32'h0, 32'h0},
        '{REG_CNT_RETRY, "CNT_RETRY", 32'h0, 32'h0},
        '{REG_CNT_BINV_OVF, "CNT_BINV_OVF", 32'h0, 32'h0},
        '{REG_CNT_BINV_OTHER, "CNT_BINV_OTHER", 32'h0, 32'h0},
        '{REG_CNT_VIC_HIT, "CNT_VIC_HIT", 32'h0, 32'h0},
        '{REG_TRK_HWM, "TRK_HWM", 32'h0, 32'h0},
        '{REG_CNT_STASH_OFFER, "CNT_STASH_OFFER", 32'h0, 32'h0},
        '{REG_CNT_STASH_ACCEPT, "CNT_STASH_ACCEPT", 32'h0, 32'h0},
        '{REG_CNT_STASH_DECLINE, "CNT_STASH_DECLINE", 32'h0, 32'h0}
    };
    for (int entry = 0; entry < 8; entry++) begin
      map.push_back('{REG_RETIRE0 + 12'(4 * entry), $sformatf("RETIRE%0d", entry), 32'h0, 32'h0});
    end
  endfunction

  // Offsets and reset values of the C header against the map
  function void check_header(string path, reg_desc_t map[$]);
    int           file;
    string        text;
    string        name;
    bit    [31:0] value;
    bit    [31:0] offsets[string];
    bit    [31:0] resets [string];
    file = $fopen(path, "r");
    if (file == 0) begin
      mhn_log::error($sformatf("header %s cannot be opened", path));
      return;
    end
    while ($fgets(
        text, file
    ) > 0) begin
      string symbol;
      if ($sscanf(text, "#define %s 0x%hu", symbol, value) != 2) continue;
      if (symbol.len() > 11 && symbol.substr(symbol.len() - 7, symbol.len() - 1) == "_OFFSET") begin
        offsets[symbol.substr(4, symbol.len()-8)] = value;
      end else if (symbol.len() > 10 && symbol.substr(
              symbol.len() - 6, symbol.len() - 1
          ) == "_RESET") begin
        resets[symbol.substr(4, symbol.len()-7)] = value;
      end
    end
    $fclose(file);
    foreach (map[index]) begin
      name = map[index].name;
      if (!offsets.exists(name)) mhn_log::error($sformatf("header: no offset of %s", name));
      else if (offsets[name] != 32'(map[index].offset)) begin
        mhn_log::error($sformatf(
                       "header: %s at %03h, map %03h", name, offsets[name], map[index].offset));
      end
      if (name == "STRAPS") continue;
      // STATUS resets to 0 and reads SCRUB_DONE once the scrub is over
      value = name == "STATUS" ? 32'h0 : map[index].reset;
      if (!resets.exists(name)) mhn_log::error($sformatf("header: no reset value of %s", name));
      else if (resets[name] != value) begin
        mhn_log::error($sformatf("header: %s resets to %08h, map %08h", name, resets[name], value));
      end
    end
    mhn_log::info($sformatf(
                  "header: %0d offsets and %0d reset values read", offsets.size(), resets.size()));
  endfunction

  task run();
    string            header;
    reg_desc_t        map     [$];
    bit        [11:0] unmapped[5] = '{12'h024, 12'h058, 12'h078, 12'h0ac, 12'hffc};
    bit        [31:0] value;
    bit               slverr;
    int               checks;

    // First cycle after reset: the ID reads with no wait state
    env.reset();
    @(negedge env.vifs[0].clk);
    read_reg(0, REG_ID, value);
    if (value != ID_VALUE) mhn_log::error($sformatf("ID in the first access reads %08h", value));
    env.wait_scrub();

    if ($value$plusargs("header=%s", header)) begin
      describe_map(0, map);
      check_header(header, map);
    end

    for (int slice = 0; slice < TB_SLICES; slice++) begin
      describe_map(slice, map);

      // Reset values, then writes of all ones with every strobe
      foreach (map[index]) begin
        expect_reg(slice, map[index].offset, '1, map[index].reset, {map[index].name, " at reset"});
        checks++;
      end
      foreach (map[index]) begin
        bit [31:0] expected;
        if (map[index].offset inside {REG_IRQ_STATUS, REG_REQERR_SEEN, REG_CTRL}) continue;
        write_reg(slice, map[index].offset, '1);
        expected = map[index].writable != 0 ? map[index].writable : map[index].reset;
        // A write clears the counters, UNEXP_COUNT and TRK_HWM
        if (map[index].offset inside {[REG_CNT_REQ : REG_CNT_VIC_HIT], REG_UNEXP_COUNT,
                                      [REG_CNT_STASH_OFFER : REG_CNT_STASH_DECLINE]})
          expected = 0;
        if (map[index].offset == REG_TRK_HWM) continue;
        expect_reg(slice, map[index].offset, '1, expected, {map[index].name, " after a write"});
        if (map[index].writable != 0) write_reg(slice, map[index].offset, map[index].reset);
        checks++;
      end

      // Byte strobes of a RW register
      for (int lane = 0; lane < 4; lane++) begin
        strobed_write(slice, REG_OFFLINE_LO, 32'hffff_ffff, 4'(1 << lane));
        expect_reg(slice, REG_OFFLINE_LO, '1, 32'hff << (8 * lane), "OFFLINE_LO after one lane");
        write_reg(slice, REG_OFFLINE_LO, 0);
        checks++;
      end

      // PURGE_START reads 0, and VIC_EN and STASH_EN hold
      write_reg(slice, REG_CTRL, 32'h0);
      expect_reg(slice, REG_CTRL, '1, 32'h0, "CTRL with VIC_EN cleared");
      write_reg(slice, REG_CTRL, 32'h4);
      expect_reg(slice, REG_CTRL, '1, 32'h4, "CTRL with STASH_EN set");
      write_reg(slice, REG_CTRL, 32'h1);
      expect_reg(slice, REG_CTRL, '1, 32'h1, "CTRL with VIC_EN set");

      // Unmapped offsets read 0
      foreach (unmapped[index]) begin
        bit [11:0] offset;
        offset = unmapped[index];
        write_reg(slice, offset, '1);
        env.apbs[slice].transfer(1'b0, offset, '0, value, slverr);
        if (value != 0 || slverr) begin
          mhn_log::error($sformatf("slice %0d unmapped %03h reads %08h", slice, offset, value));
        end
        checks++;
      end
    end

    // TRK_HWM follows a request and clears on a write
    begin
      mhn_core_req handle;
      line_addr_t  line;
      line = fresh_line(0);
      request(3, REQ_READ_UNIQUE, line, handle);
      env.wait_quiet();
      expect_reg(0, REG_TRK_HWM, 32'h7f, 32'h1, "TRK_HWM after one request");
      expect_reg(0, REG_CNT_REQ, '1, 32'h1, "CNT_REQ after one request");
      write_reg(0, REG_TRK_HWM, 0);
      expect_reg(0, REG_TRK_HWM, 32'h7f, 32'h0, "TRK_HWM after a write");
    end
    env.finish($sformatf("%0d register checks", checks));
  endtask

  task strobed_write(int slice, bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
    virtual mhn_port_if vif;
    vif = env.apbs[slice].vif;
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b1;
    vif.paddr   = addr;
    vif.pwdata  = data;
    vif.pstrb   = strobe;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    do @(posedge vif.clk); while (!vif.pready);
    @(negedge vif.clk);
    env.apbs[slice].idle();
  endtask
endclass

// ----------------------------------------------------------------------------
// Purge start refused before the scrub and while busy, busy and done
// ----------------------------------------------------------------------------

class test_purge_regs extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    bit [31:0] status;
    int unsigned start;

    // A start in the scrub is refused and logged
    env.reset();
    @(negedge env.vifs[0].clk);
    write_reg(0, REG_PURGE_TARGET, 32'd5);
    write_reg(0, REG_CTRL, 32'h3);
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_PURGE_REFUSED), 32'(1 << IRQ_PURGE_REFUSED),
               "PURGE_REFUSED after a start in the scrub");
    expect_reg(0, REG_STATUS, 32'h6, 32'h0, "STATUS after a refused start");
    env.wait_scrub();
    expect_reg(0, REG_STATUS, 32'h7, 32'h1, "STATUS after the scrub");
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_PURGE_REFUSED));

    // An accepted start, then a start while busy
    write_reg(0, REG_CTRL, 32'h3);
    expect_reg(0, REG_STATUS, 32'h6, 32'h2, "STATUS after a start");
    write_reg(0, REG_PURGE_TARGET, 32'd9);
    write_reg(0, REG_CTRL, 32'h3);
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_PURGE_REFUSED), 32'(1 << IRQ_PURGE_REFUSED),
               "PURGE_REFUSED after a start while busy");
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 40000) mhn_log::fatal("purge still busy after 40000 cycles");
    end while (status[1]);
    if (!status[2])
      mhn_log::error($sformatf("STATUS %08h after the purge: PURGE_DONE clear", status));
    expect_reg(0, REG_PURGE_TARGET, 32'h3f, 32'd9, "PURGE_TARGET written during the purge");
    env.finish($sformatf("purge of %0d sets in %0d cycles", NUM_SETS, mhn_log::cycle - start));
  endtask
endclass

// ----------------------------------------------------------------------------
// Directory check code: a corrected bit, an uncorrectable way and its retire
// ----------------------------------------------------------------------------

class test_ecc_inject extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    logic        [ROW_W-1:0] row;
    logic        [ROW_W-1:0] original_row;
    dir_row_t                raw;
    line_addr_t              line;
    mhn_core_req             handle;
    int                      set;
    boot();
    write_reg(0, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));

    // Single bit in way 14 of a set, then a request to that set
    set = 100;
    dir_access.read_row(0, set, raw);
    original_row = ROW_W'(raw);
    row = original_row;
    row[14*ENTRY_W+3] = ~row[14*ENTRY_W+3];
    dir_access.write_row(0, set, dir_row_t'(row));
    line = fresh_line(0, set);
    read_unique(4, line);
    env.wait_quiet();
    dir_access.read_row(0, set, raw);
    row = ROW_W'(raw);
    if (row[14*ENTRY_W+:ENTRY_W] != original_row[14*ENTRY_W+:ENTRY_W]) begin
      mhn_log::error("way 14 of set 100 not rewritten after a single-bit error");
    end
    expect_reg(0, REG_ECC_LOG, '1, 0, "ECC_LOG after a single-bit error");

    // Two bits in way 15 of another set
    set = 200;
    dir_access.read_row(0, set, raw);
    row = ROW_W'(raw);
    row[15*ENTRY_W+1] = ~row[15*ENTRY_W+1];
    row[15*ENTRY_W+9] = ~row[15*ENTRY_W+9];
    dir_access.write_row(0, set, dir_row_t'(row));
    line = fresh_line(0, set);
    read_unique(5, line);
    env.wait_quiet();
    expect_reg(0, REG_ECC_LOG, 32'h87ff_000f, {1'b1, 4'h0, 11'(set), 12'h0, 4'd15},
               "ECC_LOG after a double-bit error");
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR), 32'(1 << IRQ_ECC_UNCORR),
               "ECC_UNCORR after a double-bit error");
    if (env.vifs[0].irq_err !== 1'b1) mhn_log::error("irq_err low with ECC_UNCORR enabled");
    expect_reg(0, REG_RETIRE0, 32'h87ff_000f, {1'b1, 4'h0, 11'(set), 12'h0, 4'd15},
               "RETIRE0 after a double-bit error");

    // Clearing the status clears the log, and freeing the entry empties it
    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    expect_reg(0, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG valid after the status is cleared");
    write_reg(0, REG_RETIRE_FREE, 32'h1);
    expect_reg(0, REG_RETIRE0, 32'h8000_0000, 0, "RETIRE0 valid after it is freed");
    checkpoint();
    env.finish("one corrected and one uncorrectable directory entry");
  endtask
endclass

// ----------------------------------------------------------------------------
// A write of a line, then at once a read of it, with every write ID busy
// ----------------------------------------------------------------------------

class test_write_then_read_wid_full extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  // Sixteen WriteUniqueFull to other lines of the slice take every AWID while
  // their BRESPs are held back
  task fill_write_ids();
    bit busy[int];
    for (int index = 0; index < 16; index++) begin
      void'(env.ios[index%NUM_IO].queue_request(REQ_WRITE_UNIQUE_FULL, fresh_line(0)));
    end
    env.wait_cycles(200);
    foreach (env.mems[0].bresps[index]) busy[env.mems[0].bresps[index].id] = 1'b1;
    if (busy.size() != 16) begin
      mhn_log::error($sformatf("%0d write IDs wait for BRESP, expected all 16", busy.size()));
    end
  endtask

  task run();
    mhn_core_req read;
    mhn_io_req   write;
    line_addr_t  line;
    boot();
    no_backpressure();
    env.cfg.bresp_latency_min = 600;
    env.cfg.bresp_latency_max = 700;

    for (int round = 0; round < 4; round++) begin
      line = fresh_line(0);
      make_owned(20 + round, line, round[0]);
      fill_write_ids();
      if (round < 2) begin
        write = env.ios[round].queue_atomic(
            describe(REQ_ATOMIC_LOAD, AMO_ADD, 3, 8 * round, edge_value(5, 8)), line);
      end else begin
        write = env.ios[round].queue_request(REQ_WRITE_UNIQUE_PTL, line);
      end
      // The read follows once the write has taken the line
      while (write.dbid < 0 && !write.done) env.wait_cycles(1);
      read = env.cores[40+round].queue_request(REQ_READ_SHARED, line);
      env.wait_io_done(write, 40000);
      env.wait_done(read, 40000);
      atomics += round < 2;
      env.wait_quiet();
    end
    checkpoint();
    env.finish($sformatf("%0d atomics and 2 partial writes each followed by a read", atomics));
  endtask
endclass

// ----------------------------------------------------------------------------
// Atomics from a core that holds the line, then a read by the same core
// ----------------------------------------------------------------------------

class test_amo_from_sharer extends mhn_amo_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task core_atomic(int core, amo_desc_t amo, line_addr_t line);
    mhn_core_req handle;
    handle = env.cores[core].queue_atomic(amo, line);
    env.wait_done(handle);
    atomics++;
    if (handle.err != ERR_OK) begin
      mhn_log::error($sformatf(
                     "core %0d %s on %s ended with %s",
                     core,
                     mhn_amo_ref::str(
                         amo
                     ),
                     mhn_addr::str(
                         line
                     ),
                     handle.err.name()
                     ));
    end
    if (env.cores[core].state_of(line) != CS_I) begin
      mhn_log::error($sformatf("core %0d still holds %s after its atomic", core, mhn_addr::str(line)
                     ));
    end
  endtask

  task run();
    int         groups[$];
    line_addr_t line;
    boot();

    for (int round = 0; round < 4; round++) begin
      amo_desc_t amo;
      amo = describe(
          round[0] ? REQ_ATOMIC_STORE : REQ_ATOMIC_LOAD,
          amo_op_e'(round),
          3,
          8 * round,
          edge_value(
              5, 8)
      );

      // Pointer format: SH2 with the requester listed
      line = fresh_line(round % 2);
      make_shared(line, '{5, 6 + round});
      expect_state(line, $sformatf("SH2(5,%0d)", 6 + round));
      core_atomic(5, amo, line);
      expect_state(line, "INV");
      read_shared(5, line);

      // COARSE with the requester in a marked group
      line = fresh_line(round % 2);
      make_shared(line, '{5, 12, 21, 34, 47 + round});
      core_atomic(5, amo, line);
      expect_state(line, "INV");
      read_shared(5, line);

      // The requester owns the line dirty
      line = fresh_line(round % 2);
      make_owned(5, line, 1'b1);
      core_atomic(5, amo, line);
      expect_state(line, "INV");
      read_shared(5, line);
    end
    // Lines in the set and in the victim directory, from a listed core
    begin
      line_addr_t filled[$];
      fill_set(0, 901, 44, filled);
      foreach (filled[index]) begin
        core_atomic(44, describe(
                    REQ_ATOMIC_COMPARE, AMO_ADD, 1, 2 * index, edge_value(5, 2), edge_value(5, 2)),
                    filled[index]);
        expect_state(filled[index], "INV");
      end
    end

    checkpoint();
    env.finish($sformatf("%0d atomics from sharers and owners", atomics));
  endtask
endclass

// ----------------------------------------------------------------------------
// A core taken offline under traffic: flush, stop, mark offline, purge
// ----------------------------------------------------------------------------

class test_purge_offline extends mhn_test;
  localparam int Target = 7;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task purge_both();
    bit [31:0] status;
    int unsigned start;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_PURGE_TARGET, Target);
      write_reg(slice, REG_CTRL, 32'h3);
    end
    start = mhn_log::cycle;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      do begin
        read_reg(slice, REG_STATUS, status);
        if (mhn_log::cycle - start > 60000) mhn_log::fatal("purge busy after 60000 cycles");
      end while (status[1]);
      if (!status[2])
        mhn_log::error($sformatf("slice %0d: PURGE_DONE clear after the purge", slice));
    end
    mhn_log::info($sformatf(
                  "purge of core %0d took %0d cycles under traffic", Target, mhn_log::cycle - start
                  ));
  endtask

  task run();
    mhn_core    core;
    line_addr_t held    [        $];
    dir_row_t   row;
    int         dropped;
    bit         running [NUM_CORES];
    line_addr_t kept    [        $];
    boot();
    env.build_pool(4, 8);
    env.start_random(60);
    env.wait_cycles(3000);

    // Lines outside the random pool keep entries that list the core
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      line_addr_t line;
      line = fresh_line(slice);
      make_shared(line, '{Target, 3 + slice});
      kept.push_back(line);
      line = fresh_line(slice);
      read_unique(Target, line);
      kept.push_back(line);
    end

    // Stop the core and flush its cache. Clean lines are dropped without an
    // Evict, so their entries still list the core until the purge.
    core           = env.cores[Target];
    core.random_on = 1'b0;
    while (core.outstanding() != 0) env.wait_cycles(1);
    foreach (core.lines[line]) held.push_back(line);
    foreach (held[index]) begin
      mhn_core_req handle;
      if (!core.lines.exists(held[index])) continue;
      if (core.lines[held[index]].state == CS_M) begin
        handle = core.queue_request(REQ_WRITE_BACK_FULL, held[index]);
        env.wait_done(handle);
      end else begin
        core.drop_line(held[index]);
        dropped++;
      end
    end

    // Traffic pauses while the bit is set, because the model cannot tell
    // which requests in flight saw the write
    foreach (env.cores[index]) running[index] = env.cores[index].random_on;
    foreach (env.cores[index]) env.cores[index].random_on = 1'b0;
    env.wait_quiet();
    core.go_offline();
    env.rule_check.offline[Target] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_OFFLINE_LO, 32'(1 << Target));
      env.model.set_offline(slice, Target, 1'b1);
    end
    foreach (env.cores[index]) env.cores[index].random_on = running[index] && index != Target;

    // Purge both slices while the others run
    env.wait_cycles(200);
    purge_both();
    for (int slice = 0; slice < TB_SLICES; slice++) env.model.apply_purge(slice, Target);

    // No pointer entry lists the core once traffic has drained
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit sets[int];
      foreach (env.pool[index]) sets[mhn_addr::set_of(env.pool[index])] = 1'b1;
      foreach (kept[index]) sets[mhn_addr::set_of(kept[index])] = 1'b1;
      foreach (sets[set]) begin
        dir_access.read_row(slice, set, row);
        for (int way = 0; way < NUM_WAYS; way++) begin
          mhn_dir_entry entry;
          if (row.ways[way].entry.fmt inside {FMT_INV, FMT_COARSE}) continue;
          entry = mhn_scoreboard::decode(row.ways[way].entry.fmt, row.ways[way].entry.sharers);
          if (entry.lists(Target)) begin
            mhn_log::error(
                $sformatf(
                "slice %0d set %0d way %0d %s lists the purged core", slice, set, way, entry.str()
                ));
          end
        end
      end
    end
    env.finish($sformatf(
               "core %0d purged under traffic, %0d clean lines dropped before", Target, dropped));
  endtask
endclass

// ----------------------------------------------------------------------------
// Retire table full: nine uncorrectable ways, then software frees an entry
// ----------------------------------------------------------------------------

class test_ecc_retire_full extends mhn_test;
  function new(mhn_env env);
    super.new(env);
  endfunction

  task corrupt_way(int set, int way);
    logic     [ROW_W-1:0] row;
    dir_row_t             raw;
    dir_access.read_row(0, set, raw);
    row = ROW_W'(raw);
    row[way*ENTRY_W+2] = ~row[way*ENTRY_W+2];
    row[way*ENTRY_W+5] = ~row[way*ENTRY_W+5];
    dir_access.write_row(0, set, dir_row_t'(row));
    read_shared(6, fresh_line(0, set));
    env.wait_quiet();
  endtask

  task run();
    bit [31:0] value;
    boot();

    // Eight errors fill the table in order
    for (int entry = 0; entry < 8; entry++) begin
      corrupt_way((300 + entry) % NUM_SETS, 15);
      expect_reg(0, REG_RETIRE0 + 12'(4 * entry), 32'h87ff_000f, {
                 1'b1, 4'h0, 11'((300 + entry) % NUM_SETS), 12'h0, 4'd15}, $sformatf(
                 "RETIRE%0d after error %0d", entry, entry));
      write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    end
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_RETIRE_OVF), 0, "RETIRE_OVF with the table full");

    // The ninth is logged but not entered
    corrupt_way(400 % NUM_SETS, 15);
    expect_reg(0, REG_IRQ_STATUS, 32'h18, 32'h18, "ECC_UNCORR and RETIRE_OVF after the ninth");
    expect_reg(0, REG_ECC_LOG, 32'h87ff_000f, {1'b1, 4'h0, 11'(400 % NUM_SETS), 12'h0, 4'd15},
               "ECC_LOG of the ninth");
    for (int entry = 0; entry < 8; entry++) begin
      read_reg(0, REG_RETIRE0 + 12'(4 * entry), value);
      if (value[26:16] == 11'(400 % NUM_SETS)) mhn_log::error("the ninth way was entered in a full table");
    end

    // Software frees entry 3, and the next error takes it
    write_reg(0, REG_IRQ_STATUS, 32'h18);
    write_reg(0, REG_RETIRE_FREE, 32'h8);
    expect_reg(0, REG_RETIRE0 + 12'hc, 32'h8000_0000, 0, "RETIRE3 after it is freed");
    corrupt_way(500 % NUM_SETS, 14);
    expect_reg(0, REG_RETIRE0 + 12'hc, 32'h87ff_000f, {1'b1, 4'h0, 11'(500 % NUM_SETS), 12'h0, 4'd14},
               "RETIRE3 after the next error");
    expect_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_RETIRE_OVF), 0, "RETIRE_OVF after a free entry");
    checkpoint();
    env.finish("retire table filled, overflowed and freed");
  endtask
endclass

// ----------------------------------------------------------------------------
// Uncorrectable entry of a line held by a tracker or by a held-back CompAck
// ----------------------------------------------------------------------------

class test_ecc_inflight extends mhn_test;
  localparam int Owner = 10;
  localparam int Reader = 11;
  localparam int Later = 12;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Two bits of the way that holds the line; the way number, or -1
  task corrupt_line(line_addr_t line, output int found);
    logic     [ROW_W-1:0] row;
    dir_row_t             raw;
    int                   set;
    set   = mhn_addr::set_of(line);
    found = -1;
    dir_access.read_row(0, set, raw);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (raw.ways[way].entry.fmt == FMT_INV) continue;
      if (mhn_scoreboard::victim_line({raw.ways[way].entry.tag, set_idx_t'(set)}, 0) == line) begin
        found = way;
      end
    end
    if (found < 0) begin
      mhn_log::error($sformatf("%s not found in set %0d", mhn_addr::str(line), set));
      return;
    end
    row = ROW_W'(raw);
    row[found*ENTRY_W+4] = ~row[found*ENTRY_W+4];
    row[found*ENTRY_W+7] = ~row[found*ENTRY_W+7];
    dir_access.write_row(0, set, dir_row_t'(row));
  endtask

  task run();
    mhn_core_req read;
    mhn_core_req handle;
    line_addr_t  line;
    int          set;
    int          way;
    bit          held_ack;
    held_ack = $test$plusargs("held_ack");
    boot();
    no_backpressure();
    write_reg(0, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));
    set  = 700 % NUM_SETS;
    line = fresh_line(0, set);
    make_owned(Owner, line, 1'b0);

    // The ReadShared holds the line: its snoop response, or its CompAck, is late
    if (held_ack) env.xbar.add_rule(1'b0, Reader, HOME_NODE_BASE, int'(RSP_COMP_ACK), 1500, 1);
    else env.xbar.add_rule(1'b0, Owner, HOME_NODE_BASE, int'(RSP_SNP_RESP_FWDED), 1500, 1);
    read = env.cores[Reader].queue_request(REQ_READ_SHARED, line);
    env.wait_cycles(300);
    if (held_ack && !read.done) mhn_log::error("ReadShared not complete before its CompAck");

    // The loss is reported when another request reads the row
    corrupt_line(line, way);
    request(Later, REQ_READ_SHARED, fresh_line(0, set), handle);
    expect_reg(0, REG_ECC_LOG, 32'h87ff_000f, {1'b1, 4'h0, 11'(set), 12'h0, 4'(way)},
               "ECC_LOG of the held line");
    env.wait_done(read, 5000);

    // Every copy is still tracked: a ReadUnique snoops both holders
    env.wait_quiet();
    expect_state(line, $sformatf("SH2(%0d,%0d)", Owner, Reader));
    request(Later + 1, REQ_READ_UNIQUE, line, handle);
    checkpoint();
    env.finish($sformatf(
               "uncorrectable way %0d of a line held by %s",
               way,
               held_ack ? "a CompAck entry" : "a tracker"
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A purge crossing a promotion into the purged set
// ----------------------------------------------------------------------------

class test_purge_promotion extends mhn_test;
  localparam int Target = 9;
  localparam int Set = 0;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t         lines   [$];
    mhn_io_req          write;
    bit          [31:0] status;
    dir_row_t           row;
    vic_entry_t         victim;
    int unsigned        start;
    int                 demoted;
    boot();
    no_backpressure();

    // Seventeen lines listing the core in set 0, so one is demoted
    for (int index = 0; index < NUM_WAYS + 1; index++) begin
      lines.push_back(fresh_line(0, Set));
      make_shared(lines[index], '{Target, 20 + index % 4});
    end
    env.wait_quiet();
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(0, index, victim);
      demoted += victim.vstate == VIC_VALID;
    end
    if (demoted != 1)
      mhn_log::error($sformatf("%0d victim entries after 17 lines in a set", demoted));

    // The core drops its copies silently and goes offline
    foreach (lines[index]) env.cores[Target].drop_line(lines[index]);
    env.cores[Target].go_offline();
    env.rule_check.offline[Target] = 1'b1;
    env.model.set_offline(0, Target, 1'b1);
    write_reg(0, REG_OFFLINE_LO, 32'(1 << Target));

    // Set 0 is purged first, while a write frees a way and the victim entry
    // is promoted into it
    write_reg(0, REG_PURGE_TARGET, Target);
    write = env.ios[0].queue_request(REQ_WRITE_UNIQUE_FULL, lines[1]);
    write_reg(0, REG_CTRL, 32'h3);
    env.wait_io_done(write);
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 40000) mhn_log::fatal("purge busy after 40000 cycles");
    end while (status[1]);
    if (!status[2]) mhn_log::error("PURGE_DONE clear after the purge");
    env.model.apply_purge(0, Target);
    env.wait_quiet();

    // Neither the ways nor the victim entries list the core
    dir_access.read_row(0, Set, row);
    for (int way = 0; way < NUM_WAYS; way++) begin
      mhn_dir_entry entry;
      if (row.ways[way].entry.fmt inside {FMT_INV, FMT_COARSE}) continue;
      entry = mhn_scoreboard::decode(row.ways[way].entry.fmt, row.ways[way].entry.sharers);
      if (entry.lists(Target)) begin
        mhn_log::error($sformatf("set %0d way %0d %s lists the purged core", Set, way, entry.str()
                       ));
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      mhn_dir_entry entry;
      dir_access.read_victim(0, index, victim);
      // The freed way takes the demoted entry back
      if (victim.vstate != VIC_FREE) begin
        mhn_log::error($sformatf(
                       "victim entry %0d still in use after a way of set %0d was freed", index, Set
                       ));
      end
      if (victim.vstate != VIC_VALID || victim.fmt == FMT_COARSE) continue;
      entry = mhn_scoreboard::decode(victim.fmt, victim.sharers);
      if (entry.lists(Target)) begin
        mhn_log::error($sformatf("victim entry %0d %s lists the purged core", index, entry.str()));
      end
    end
    env.finish("purge of set 0 crossing a promotion");
  endtask
endclass
