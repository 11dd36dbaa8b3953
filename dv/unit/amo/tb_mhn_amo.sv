// ============================================================================
// tb_mhn_amo.sv : Unit test of the atomic ALU
// ============================================================================

module tb_mhn_amo;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;

  localparam int Latency = 2;
  localparam int WatchdogLimit = 64;
  localparam int CycleLimit = 400_000;
  localparam int RandomOperations = 40_000;
  localparam int RandomResets = 8;
  localparam int NumEdges = 10;
  localparam int MaxBytes = 16;
  localparam int MaxReports = 30;
  localparam int NumSizes = 5;
  localparam int NumAmoOps = 8;
  localparam mhn_pkg::req_op_e AluOpcodes[2] = '{
      mhn_pkg::REQ_ATOMIC_STORE,
      mhn_pkg::REQ_ATOMIC_LOAD
  };

  typedef logic [MaxBytes*8-1:0] value_t;
  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [BE_W-1:0] beat_be_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic      clk;
  logic      rst_n;
  logic      in_valid;
  req_op_e   in_opcode;
  amo_size_t in_size;
  amo_op_e   in_amo_op;
  beat_ofs_t in_offset;
  beat_t     in_old_data;
  beat_t     in_operand_data;
  beat_be_t  in_operand_be;
  logic      out_valid;
  beat_t     out_new_data;
  beat_t     out_old_data;
  beat_be_t  out_old_be;
  logic      out_match;

  mhn_amo u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_opcode      (in_opcode),
      .in_size        (in_size),
      .in_amo_op      (in_amo_op),
      .in_offset      (in_offset),
      .in_old_data    (in_old_data[in_offset[BEAT_OFS_W-1]*AMO_WINDOW_W+:AMO_WINDOW_W]),
      .in_operand_data(in_operand_data),
      .in_operand_be  (in_operand_be),
      .out_valid      (out_valid),
      .out_new_data   (out_new_window),
      .out_old_data   (out_old_window),
      .out_old_be     (out_old_be_window),
      .out_match      (out_match)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The unit sees the 16-byte window of the addressed bytes. Its results are
  // placed back into the beat as the data buffer places them, so the checks
  // below compare whole beats.
  logic  [    AMO_WINDOW_W-1:0] out_new_window;
  logic  [    AMO_WINDOW_W-1:0] out_old_window;
  logic  [AMO_WINDOW_BYTES-1:0] out_old_be_window;
  beat_t                        placed_old_data   [Latency];
  logic                         placed_window     [Latency];

  always @(posedge clk) begin
    placed_old_data[0] <= in_old_data;
    placed_window[0]   <= in_offset[BEAT_OFS_W-1];
    for (int stage = 1; stage < Latency; stage++) begin
      placed_old_data[stage] <= placed_old_data[stage-1];
      placed_window[stage]   <= placed_window[stage-1];
    end
  end

  always_comb begin
    out_new_data = placed_old_data[Latency-1];
    out_old_data = '0;
    out_old_be = '0;
    out_new_data[placed_window[Latency-1]*AMO_WINDOW_W+:AMO_WINDOW_W] = out_new_window;
    out_old_data[placed_window[Latency-1]*AMO_WINDOW_W+:AMO_WINDOW_W] = out_old_window;
    out_old_be[placed_window[Latency-1]*AMO_WINDOW_BYTES+:AMO_WINDOW_BYTES] = out_old_be_window;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    req_op_e   opcode;
    amo_size_t size;
    amo_op_e   amo_op;
    beat_ofs_t offset;
    beat_t     old_data;
    beat_t     operand_data;
    beat_be_t  operand_be;
  } operation_t;

  typedef struct {
    beat_t    new_data;
    beat_t    old_data;
    beat_be_t old_be;
    logic     match;
  } result_t;

  typedef struct {
    int         number;
    int         issue_cycle;
    string      phase;
    operation_t operation;
    result_t    result;
  } expected_t;

  function automatic int size_bytes(amo_size_t size);
    return 1 << size;
  endfunction

  function automatic value_t width_mask(int bytes);
    if (bytes >= MaxBytes) return '1;
    return (value_t'(1) << (8 * bytes)) - value_t'(1);
  endfunction

  // Little-endian value of the bytes at the offset, bytes with be low read as zero
  function automatic value_t read_value(beat_t data, beat_be_t be, int offset, int bytes);
    value_t value;
    value = '0;
    for (int i = 0; i < bytes; i++) begin
      if (be[offset+i]) value[8*i+:8] = data[8*(offset+i)+:8];
    end
    return value;
  endfunction

  function automatic beat_t write_value(beat_t data, int offset, int bytes, value_t value);
    beat_t written;
    written = data;
    for (int i = 0; i < bytes; i++) written[8*(offset+i)+:8] = value[8*i+:8];
    return written;
  endfunction

  function automatic beat_be_t byte_span(int offset, int bytes);
    beat_be_t span;
    span = '0;
    for (int i = 0; i < bytes; i++) span[offset+i] = 1'b1;
    return span;
  endfunction

  function automatic longint as_signed(logic [63:0] value, int bits);
    longint shifted;
    shifted = longint'(value << (64 - bits));
    return shifted >>> (64 - bits);
  endfunction

  function automatic logic [63:0] alu(amo_op_e amo_op, logic [63:0] old_value, logic [63:0] operand,
                                      int bytes);
    int          bits;
    logic [63:0] result;
    bits = 8 * bytes;
    case (amo_op)
      AMO_ADD: result = old_value + operand;
      AMO_CLR: result = old_value & ~operand;
      AMO_SET: result = old_value | operand;
      AMO_EOR: result = old_value ^ operand;
      AMO_SMAX:
      result = (as_signed(old_value, bits) > as_signed(operand, bits)) ? old_value : operand;
      AMO_SMIN:
      result = (as_signed(old_value, bits) < as_signed(operand, bits)) ? old_value : operand;
      AMO_UMAX: result = (old_value > operand) ? old_value : operand;
      AMO_UMIN: result = (old_value < operand) ? old_value : operand;
      default: result = 'x;
    endcase
    return result & 64'(width_mask(bytes));
  endfunction

  function automatic result_t model(operation_t operation);
    result_t result;
    int      bytes;
    int      offset;
    value_t  old_value;
    value_t  operand;
    value_t  swap_value;
    value_t  new_value;
    bytes        = size_bytes(operation.size);
    offset       = int'(operation.offset);
    old_value    = read_value(operation.old_data, '1, offset, bytes);
    operand      = read_value(operation.operand_data, operation.operand_be, offset, bytes);
    new_value    = old_value;
    result.match = 1'b0;

    case (operation.opcode)
      REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD: begin
        new_value = value_t'(alu(operation.amo_op, old_value[63:0], operand[63:0], bytes));
      end
      REQ_ATOMIC_SWAP: new_value = operand;
      REQ_ATOMIC_COMPARE: begin
        swap_value =
            read_value(operation.operand_data, operation.operand_be, offset ^ bytes, bytes);
        result.match = (old_value == operand);
        if (result.match) new_value = swap_value;
      end
      default: new_value = 'x;
    endcase

    result.new_data = write_value(operation.old_data, offset, bytes, new_value);
    result.old_data = write_value('0, offset, bytes, old_value);
    result.old_be   = byte_span(offset, bytes);
    return result;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic beat_t random_beat();
    beat_t beat;
    for (int word = 0; word < DATA_W / 32; word++) beat[32*word+:32] = $urandom;
    return beat;
  endfunction

  function automatic value_t random_value(int bytes);
    value_t value;
    for (int word = 0; word < MaxBytes / 4; word++) value[32*word+:32] = $urandom;
    return value & width_mask(bytes);
  endfunction

  // Boundary values of a size, with patterns that carry across byte lanes
  function automatic value_t edge_value(int bytes, int index);
    value_t mask;
    value_t most_negative;
    mask          = width_mask(bytes);
    most_negative = value_t'(1) << (8 * bytes - 1);
    case (index)
      0:       return '0;
      1:       return value_t'(1);
      2:       return mask;
      3:       return most_negative;
      4:       return mask >> 1;
      5:       return {(MaxBytes / 2) {16'h00ff}} & mask;
      6:       return {MaxBytes{8'h01}} & mask;
      7:       return mask ^ value_t'(1);
      8:       return most_negative | value_t'(1);
      default: return value_t'(8'hff) & mask;
    endcase
  endfunction

  function automatic value_t pick_value(int bytes);
    if ($urandom_range(99) < 35) return edge_value(bytes, $urandom_range(NumEdges - 1));
    return random_value(bytes);
  endfunction

  // Operand beat with be on exactly the addressed bytes, and the swap value beside them
  function automatic operation_t build(req_op_e opcode, amo_op_e amo_op, amo_size_t size,
                                       int offset, value_t old_value, value_t operand,
                                       value_t swap_value);
    operation_t operation;
    int         bytes;
    bytes                  = size_bytes(size);
    operation.opcode       = opcode;
    operation.size         = size;
    operation.amo_op       = amo_op;
    operation.offset       = beat_ofs_t'(offset);
    operation.old_data     = write_value(random_beat(), offset, bytes, old_value);
    operation.operand_data = write_value(random_beat(), offset, bytes, operand);
    operation.operand_be   = byte_span(offset, bytes);
    if (opcode == REQ_ATOMIC_COMPARE) begin
      operation.operand_data =
          write_value(operation.operand_data, offset ^ bytes, bytes, swap_value);
      operation.operand_be |= byte_span(offset ^ bytes, bytes);
    end
    return operation;
  endfunction

  function automatic amo_size_t random_size(req_op_e opcode);
    if (opcode == REQ_ATOMIC_COMPARE) return amo_size_t'($urandom_range(1, 4));
    return amo_size_t'($urandom_range(0, 3));
  endfunction

  function automatic int random_offset(amo_size_t size);
    int bytes;
    bytes = size_bytes(size);
    return bytes * $urandom_range(BE_W / bytes - 1);
  endfunction

  function automatic req_op_e random_opcode();
    int choice;
    choice = $urandom_range(9);
    case (choice)
      0, 1, 2: return REQ_ATOMIC_STORE;
      3, 4, 5: return REQ_ATOMIC_LOAD;
      6:       return REQ_ATOMIC_SWAP;
      default: return REQ_ATOMIC_COMPARE;
    endcase
  endfunction

  function automatic amo_op_e random_amo_op();
    return amo_op_e'($urandom_range(NumAmoOps - 1));
  endfunction

  function automatic operation_t random_operation();
    operation_t operation;
    req_op_e    opcode;
    amo_size_t  size;
    int         bytes;
    value_t     old_value;
    value_t     operand;
    value_t     swap_value;
    opcode     = random_opcode();
    size       = random_size(opcode);
    bytes      = size_bytes(size);
    old_value  = pick_value(bytes);
    operand    = pick_value(bytes);
    swap_value = pick_value(bytes);
    if (opcode == REQ_ATOMIC_COMPARE && $urandom_range(1) == 1) operand = old_value;
    operation =
        build(opcode, random_amo_op(), size, random_offset(size), old_value, operand, swap_value);

    // Holes in the operand be, read as zero by the unit
    if ($urandom_range(99) < 8) operation.operand_be &= beat_be_t'({$urandom, $urandom});
    return operation;
  endfunction

  // ==========================================================================
  // Driver and scoreboard state
  // ==========================================================================

  expected_t expected                [       $];
  string     phase;
  int        cycle;
  int        error_count;
  int        report_count;
  int        issued;
  int        checked;
  int        results_dropped;
  bit        last_issued;
  bit        last_out_valid;
  bit        short_reset;

  // Coverage counters, checked at the end
  int        cover_operation         [       4] [NumAmoOps] [NumSizes];
  int        cover_offset            [NumSizes] [     BE_W];
  int        cover_compare           [NumSizes] [        2];
  int        cover_back_to_back;
  int        cover_back_to_back_out;
  int        cover_gap;
  int        cover_holes;
  int        cover_reset_full;
  int        cover_first_after_reset;
  int        cover_short_reset;

  function automatic int opcode_index(req_op_e opcode);
    return int'(opcode) - int'(REQ_ATOMIC_STORE);
  endfunction

  function automatic string describe(expected_t item);
    operation_t operation;
    int         bytes;
    int         offset;
    value_t     old_value;
    value_t     operand;
    value_t     swap_value;
    string      text;
    operation = item.operation;
    bytes = size_bytes(operation.size);
    offset = int'(operation.offset);
    old_value = read_value(operation.old_data, '1, offset, bytes);
    operand = read_value(operation.operand_data, operation.operand_be, offset, bytes);
    swap_value = read_value(operation.operand_data, operation.operand_be, offset ^ bytes, bytes);
    text = $sformatf("%s #%0d issued in cycle %0d:", item.phase, item.number, item.issue_cycle);
    text = {text, $sformatf(" %s %s", operation.opcode.name(), operation.amo_op.name())};
    text = {text, $sformatf(" size %0d offset %0d", operation.size, offset)};
    text = {text, $sformatf(" old %h operand %h", old_value, operand)};
    if (operation.opcode == REQ_ATOMIC_COMPARE) text = {text, $sformatf(" swap %h", swap_value)};
    return {text, $sformatf(" be %h", operation.operand_be)};
  endfunction

  function automatic void fail(string text);
    error_count++;
    if (report_count < MaxReports) begin
      $error("%s", text);
      report_count++;
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  task automatic drive_idle();
    @(negedge clk);
    in_valid        = 1'b0;
    in_opcode       = req_op_e'($urandom_range(31));
    in_size         = amo_size_t'($urandom_range(7));
    in_amo_op       = amo_op_e'($urandom_range(NumAmoOps - 1));
    in_offset       = beat_ofs_t'($urandom_range(BE_W - 1));
    in_old_data     = random_beat();
    in_operand_data = random_beat();
    in_operand_be   = beat_be_t'($urandom);
    last_issued     = 1'b0;
  endtask

  function automatic beat_be_t operand_span(operation_t operation);
    int bytes;
    int offset;
    bytes  = size_bytes(operation.size);
    offset = int'(operation.offset);
    if (operation.opcode == REQ_ATOMIC_COMPARE) begin
      return byte_span(offset, bytes) | byte_span(offset ^ bytes, bytes);
    end
    return byte_span(offset, bytes);
  endfunction

  // Applies the operation in the current low phase, for use right after reset release
  task automatic apply(operation_t operation);
    expected_t item;
    logic [2:0] amo_index;
    in_valid         = 1'b1;
    in_opcode        = operation.opcode;
    in_size          = operation.size;
    in_amo_op        = operation.amo_op;
    in_offset        = operation.offset;
    in_old_data      = operation.old_data;
    in_operand_data  = operation.operand_data;
    in_operand_be    = operation.operand_be;

    item.number      = issued;
    item.issue_cycle = cycle;
    item.phase       = phase;
    item.operation   = operation;
    item.result      = model(operation);
    expected.push_back(item);
    issued++;

    // Coverage
    amo_index = 0;
    if (operation.opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD}) begin
      amo_index = operation.amo_op;
    end
    cover_operation[opcode_index(operation.opcode)][amo_index][operation.size]++;
    cover_offset[operation.size][operation.offset]++;
    if (operation.opcode == REQ_ATOMIC_COMPARE) cover_compare[operation.size][item.result.match]++;
    if (last_issued) cover_back_to_back++;
    else cover_gap++;
    if (operation.operand_be != operand_span(operation)) cover_holes++;
    last_issued = 1'b1;
  endtask

  task automatic drive(operation_t operation);
    @(negedge clk);
    apply(operation);
  endtask

  // Reset asserted between edges in either clock phase. Every operation in flight is lost,
  // the one at the outputs included when reset falls in the high phase. A pulse holds at least
  // one rising edge unless +short_reset is given, because the latency assertion of the bound
  // checker samples reset only at edges and fails after a pulse that no edge sees.
  task automatic pulse_reset(bit high_phase, int hold_cycles);
    if (high_phase) @(posedge clk);
    else @(negedge clk);
    repeat ($urandom_range(1, 4)) #1;
    if (expected.size() >= 2) cover_reset_full++;
    results_dropped += expected.size();
    rst_n    = 1'b0;
    in_valid = 1'b0;
    expected.delete();
    last_issued = 1'b0;
    if (short_reset && high_phase && hold_cycles == 1) cover_short_reset++;
    else repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Scoreboard and watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) $fatal(1, "test did not finish in %0d cycles", CycleLimit);
  end

  always @(negedge clk) begin
    expected_t item;
    bit        due;
    int        latency;
    if (rst_n !== 1'b1) begin
      if (out_valid !== 1'b0) fail($sformatf("out_valid %b in reset", out_valid));
      last_out_valid = 1'b0;
    end else begin
      due = (expected.size() != 0) && (expected[0].issue_cycle + Latency == cycle);

      if (out_valid === 1'b1 && expected.size() == 0) begin
        fail($sformatf("out_valid in cycle %0d with no operation in flight", cycle));
      end else if (out_valid === 1'b1) begin
        item = expected.pop_front();
        if (!due) begin
          latency = cycle - item.issue_cycle;
          fail($sformatf("result after %0d cycles: %s", latency, describe(item)));
        end
        check_result(item);
      end else if (out_valid !== 1'b0) begin
        fail($sformatf("out_valid %b in cycle %0d", out_valid, cycle));
      end else if (due) begin
        fail($sformatf("no result in cycle %0d: %s", cycle, describe(expected[0])));
      end

      if (out_valid === 1'b1 && last_out_valid) cover_back_to_back_out++;
      last_out_valid = (out_valid === 1'b1);

      if (expected.size() != 0 && cycle - expected[0].issue_cycle > WatchdogLimit) begin
        $fatal(1, "watchdog: no result for %0d cycles: %s", cycle - expected[0].issue_cycle,
               describe(expected[0]));
      end
    end
  end

  task automatic check_result(expected_t item);
    result_t want;
    string   where;
    want  = item.result;
    where = describe(item);
    checked++;
    if (out_new_data !== want.new_data) begin
      fail($sformatf("out_new_data %h, expected %h: %s", out_new_data, want.new_data, where));
    end
    if (out_old_data !== want.old_data) begin
      fail($sformatf("out_old_data %h, expected %h: %s", out_old_data, want.old_data, where));
    end
    if (out_old_be !== want.old_be) begin
      fail($sformatf("out_old_be %h, expected %h: %s", out_old_be, want.old_be, where));
    end
    if (out_match !== want.match) begin
      fail($sformatf("out_match %b, expected %b: %s", out_match, want.match, where));
    end
  endtask

  // ==========================================================================
  // Directed cases with literal results
  // ==========================================================================

  typedef struct {
    req_op_e   opcode;
    amo_op_e   amo_op;
    amo_size_t size;
    int        offset;
    value_t    old_value;
    value_t    operand;
    value_t    swap_value;
    value_t    new_value;
    logic      match;
  } literal_t;

  literal_t literals[$];

  function automatic void add_literal(req_op_e opcode, amo_op_e amo_op, amo_size_t size, int offset,
                                      value_t old_value, value_t operand, value_t swap_value,
                                      value_t new_value, logic match);
    literal_t literal;
    literal.opcode     = opcode;
    literal.amo_op     = amo_op;
    literal.size       = size;
    literal.offset     = offset;
    literal.old_value  = old_value;
    literal.operand    = operand;
    literal.swap_value = swap_value;
    literal.new_value  = new_value;
    literal.match      = match;
    literals.push_back(literal);
  endfunction

  function automatic void load_literals();
    // Arithmetic and carries
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 0, 0, 128'hff, 128'h01, 0, 128'h00, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_ADD, 1, 2, 128'h00ff, 128'h0001, 0, 128'h0100, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 1, 30, 128'hffff, 128'h0001, 0, 128'h0000, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_ADD, 2, 4, 128'hffff_ffff, 128'h0000_0001, 0, 128'h0000_0000,
                0);
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 2, 28, 128'h0000_ffff, 128'h0000_0001, 0, 128'h0001_0000,
                0);
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 2, 8, 128'h00ff_00ff, 128'h0101_0101, 0, 128'h0200_0200,
                0);
    add_literal(REQ_ATOMIC_STORE, AMO_ADD, 3, 24, 128'h7fff_ffff_ffff_ffff, 128'h1, 0,
                128'h8000_0000_0000_0000, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 3, 0, 128'hffff_ffff_ffff_ffff, 128'hffff_ffff_ffff_ffff,
                0, 128'hffff_ffff_ffff_fffe, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_ADD, 3, 16, 128'h0000_0000_ffff_ffff, 128'h1, 0,
                128'h0000_0001_0000_0000, 0);

    // Bitwise
    add_literal(REQ_ATOMIC_LOAD, AMO_CLR, 1, 30, 128'hf0f0, 128'h00ff, 0, 128'hf000, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_SET, 0, 31, 128'h0f, 128'ha0, 0, 128'haf, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_EOR, 3, 8, 128'hffff_0000_ffff_0000, 128'hff00_ff00_ff00_ff00,
                0, 128'h00ff_ff00_00ff_ff00, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_CLR, 2, 12, 128'hffff_ffff, 128'hffff_ffff, 0, 128'h0, 0);

    // Signed compares
    add_literal(REQ_ATOMIC_LOAD, AMO_SMAX, 0, 7, 128'h80, 128'h7f, 0, 128'h7f, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_SMAX, 0, 3, 128'hff, 128'h00, 0, 128'h00, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_SMIN, 1, 6, 128'h8000, 128'h7fff, 0, 128'h8000, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_SMIN, 2, 20, 128'h0000_0001, 128'hffff_ffff, 0, 128'hffff_ffff,
                0);
    add_literal(REQ_ATOMIC_LOAD, AMO_SMIN, 3, 8, 128'hffff_ffff_ffff_ffff, 128'h1, 0,
                128'hffff_ffff_ffff_ffff, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_SMAX, 3, 24, 128'h8000_0000_0000_0000,
                128'h7fff_ffff_ffff_ffff, 0, 128'h7fff_ffff_ffff_ffff, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_SMAX, 2, 0, 128'h1234_5678, 128'h1234_5678, 0, 128'h1234_5678,
                0);

    // Unsigned compares
    add_literal(REQ_ATOMIC_LOAD, AMO_UMAX, 0, 9, 128'h80, 128'h7f, 0, 128'h80, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_UMAX, 3, 0, 128'hffff_ffff_ffff_ffff, 128'h0, 0,
                128'hffff_ffff_ffff_ffff, 0);
    add_literal(REQ_ATOMIC_LOAD, AMO_UMIN, 2, 16, 128'h8000_0000, 128'h7fff_ffff, 0, 128'h7fff_ffff,
                0);
    add_literal(REQ_ATOMIC_LOAD, AMO_UMIN, 3, 8, 128'h8000_0000_0000_0000, 128'h7fff_ffff_ffff_ffff,
                0, 128'h7fff_ffff_ffff_ffff, 0);
    add_literal(REQ_ATOMIC_STORE, AMO_UMIN, 1, 10, 128'h0000, 128'hffff, 0, 128'h0000, 0);

    // Swap
    add_literal(REQ_ATOMIC_SWAP, AMO_UMIN, 3, 16, 128'h0123_4567_89ab_cdef,
                128'hfedc_ba98_7654_3210, 0, 128'hfedc_ba98_7654_3210, 0);
    add_literal(REQ_ATOMIC_SWAP, AMO_ADD, 0, 5, 128'h11, 128'h22, 0, 128'h22, 0);

    // Compare, with the swap value on either side of the compare value
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 1, 0, 128'hbeef, 128'hbeef, 128'h1234, 128'h1234, 1);
    add_literal(REQ_ATOMIC_COMPARE, AMO_SMAX, 1, 2, 128'hbeef, 128'hbeef, 128'h1234, 128'h1234, 1);
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 1, 14, 128'hbeef, 128'hbeee, 128'h1234, 128'hbeef, 0);
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 2, 12, 128'hdead_beef, 128'hdead_beee, 128'h0,
                128'hdead_beef, 0);
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 3, 8, 128'h0123_4567_89ab_cdef,
                128'h0123_4567_89ab_cdef, 128'hffff_ffff_ffff_ffff, 128'hffff_ffff_ffff_ffff, 1);
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 4, 16, 128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff,
                128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff,
                128'hffee_ddcc_bbaa_9988_7766_5544_3322_1100,
                128'hffee_ddcc_bbaa_9988_7766_5544_3322_1100, 1);
    add_literal(REQ_ATOMIC_COMPARE, AMO_ADD, 4, 0, 128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff,
                128'h8011_2233_4455_6677_8899_aabb_ccdd_eeff, 128'h0,
                128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff, 0);
  endfunction

  function automatic operation_t literal_operation(literal_t row);
    return build(row.opcode, row.amo_op, row.size, row.offset, row.old_value, row.operand,
                 row.swap_value);
  endfunction

  // The model must agree with every hand-computed row before it is trusted
  function automatic void check_model();
    operation_t operation;
    result_t    result;
    value_t     seen;
    int         bytes;
    foreach (literals[row]) begin
      operation = literal_operation(literals[row]);
      result    = model(operation);
      bytes     = size_bytes(literals[row].size);
      seen      = read_value(result.new_data, '1, literals[row].offset, bytes);
      if (seen !== literals[row].new_value || result.match !== literals[row].match) begin
        fail($sformatf("model row %0d: new %h match %b", row, seen, result.match));
      end
    end
  endfunction

  task automatic run_literals();
    phase = "literal";
    foreach (literals[row]) drive(literal_operation(literals[row]));
  endtask

  // ==========================================================================
  // Sweeps
  // ==========================================================================

  task automatic drive_alu(req_op_e opcode, int amo_op, int size, int offset, value_t old_value,
                           value_t operand);
    drive(build(opcode, amo_op_e'(amo_op), amo_size_t'(size), offset, old_value, operand, '0));
  endtask

  task automatic drive_compare(int size, int offset, value_t old_value, value_t compare,
                               value_t swap);
    amo_op_e   amo_op;
    amo_size_t size_field;
    amo_op     = random_amo_op();
    size_field = amo_size_t'(size);
    drive(build(REQ_ATOMIC_COMPARE, amo_op, size_field, offset, old_value, compare, swap));
  endtask

  // Every ALU operation, size and aligned offset with every pair of boundary values
  task automatic run_alu_sweep();
    int      bytes;
    req_op_e opcode;
    value_t  old_value;
    phase = "alu sweep";
    for (int amo_op = 0; amo_op < NumAmoOps; amo_op++) begin
      for (int size = 0; size <= 3; size++) begin
        bytes = 1 << size;
        for (int offset = 0; offset < BE_W; offset += bytes) begin
          for (int old_index = 0; old_index < NumEdges; old_index++) begin
            old_value = edge_value(bytes, old_index);
            for (int index = 0; index < NumEdges; index++) begin
              opcode = ((old_index + index) % 2 == 1) ? REQ_ATOMIC_LOAD : REQ_ATOMIC_STORE;
              drive_alu(opcode, amo_op, size, offset, old_value, edge_value(bytes, index));
            end
          end
        end
      end
    end
  endtask

  // Both opcodes of every ALU operation at every size, on random values
  task automatic run_opcode_sweep();
    int     bytes;
    int     offset;
    value_t old_value;
    value_t operand;
    phase = "opcode sweep";
    for (int amo_op = 0; amo_op < NumAmoOps; amo_op++) begin
      for (int size = 0; size <= 3; size++) begin
        bytes = 1 << size;
        repeat (8) begin
          foreach (AluOpcodes[index]) begin
            offset    = random_offset(amo_size_t'(size));
            old_value = pick_value(bytes);
            operand   = pick_value(bytes);
            drive_alu(AluOpcodes[index], amo_op, size, offset, old_value, operand);
          end
        end
      end
    end
  endtask

  task automatic run_swap_sweep();
    int     bytes;
    value_t old_value;
    value_t operand;
    phase = "swap sweep";
    for (int size = 0; size <= 3; size++) begin
      bytes = 1 << size;
      for (int offset = 0; offset < BE_W; offset += bytes) begin
        for (int old_index = 0; old_index < NumEdges; old_index++) begin
          old_value = edge_value(bytes, old_index);
          for (int index = 0; index < NumEdges; index++) begin
            operand = edge_value(bytes, index);
            drive_alu(REQ_ATOMIC_SWAP, int'(random_amo_op()), size, offset, old_value, operand);
          end
        end
      end
    end
  endtask

  // Match, and a mismatch in the lowest and highest bit of each byte, at every size and offset
  task automatic run_compare_sweep();
    int     bytes;
    value_t old_value;
    value_t flipped;
    phase = "compare sweep";
    for (int size = 1; size <= 4; size++) begin
      bytes = 1 << size;
      for (int offset = 0; offset < BE_W; offset += bytes) begin
        for (int index = 0; index < NumEdges; index++) begin
          old_value = edge_value(bytes, index);
          drive_compare(size, offset, old_value, old_value, pick_value(bytes));
        end
        old_value = random_value(bytes);
        drive_compare(size, offset, old_value, old_value, old_value);
        for (int position = 0; position < bytes; position++) begin
          for (int bit_index = 0; bit_index < 8; bit_index += 7) begin
            flipped = old_value ^ (value_t'(1) << (8 * position + bit_index));
            drive_compare(size, offset, old_value, flipped, pick_value(bytes));
          end
        end
      end
    end
  endtask

  // Operand bytes outside be and the ALU operation of Swap and Compare carry unknown values
  task automatic run_unknown_inputs();
    operation_t operation;
    beat_t      data;
    phase = "unknown ignored inputs";
    for (int count = 0; count < 400; count++) begin
      operation = random_operation();
      data      = operation.operand_data;
      for (int position = 0; position < BE_W; position++) begin
        if (!operation.operand_be[position]) data[8*position+:8] = 'x;
      end
      operation.operand_data = data;
      if (operation.opcode inside {REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE}) begin
        operation.amo_op = amo_op_e'('x);
      end
      drive(operation);
    end
  endtask

  // ==========================================================================
  // Random traffic with gaps and resets
  // ==========================================================================

  task automatic run_random();
    int choice;
    int valid_percent;
    int window;
    int reset_points  [$];
    phase = "random";
    for (int count = 0; count < RandomResets; count++) begin
      reset_points.push_back($urandom_range(100, RandomOperations - 100));
    end

    window = 0;
    for (int count = 0; count < RandomOperations; count++) begin
      if (window == 0) begin
        window = $urandom_range(20, 300);
        choice = $urandom_range(3);
        case (choice)
          0:       valid_percent = 100;
          1:       valid_percent = 90;
          2:       valid_percent = 50;
          default: valid_percent = 10;
        endcase
      end
      window--;

      while ($urandom_range(99) >= valid_percent) drive_idle();
      drive(random_operation());
      if (count inside {reset_points}) begin
        pulse_reset(1'($urandom_range(1)), $urandom_range(1, 3));
        apply(random_operation());
        cover_first_after_reset++;
      end
    end
  endtask

  // Back-to-back streams cut by reset in both phases, and resumed at once or after a gap
  task automatic run_reset_streams();
    phase = "reset stream";
    for (int round = 0; round < 16; round++) begin
      repeat ($urandom_range(3, 12)) drive(random_operation());
      pulse_reset(1'(round % 2), 1 + (round / 2) % 3);
      if (round % 4 < 2) begin
        apply(random_operation());
        cover_first_after_reset++;
      end else begin
        repeat ($urandom_range(1, 4)) drive_idle();
      end
      repeat ($urandom_range(3, 12)) drive(random_operation());
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  function automatic void check_coverage();
    amo_op_e amo_name;
    for (int amo_op = 0; amo_op < NumAmoOps; amo_op++) begin
      amo_name = amo_op_e'(amo_op);
      for (int size = 0; size <= 3; size++) begin
        if (cover_operation[0][amo_op][size] == 0 || cover_operation[1][amo_op][size] == 0) begin
          fail($sformatf("not covered: %s at size %0d", amo_name.name(), size));
        end
      end
    end
    for (int size = 0; size <= 3; size++) begin
      if (cover_operation[2][0][size] == 0) fail($sformatf("not covered: swap at size %0d", size));
    end
    for (int size = 1; size <= 4; size++) begin
      if (cover_compare[size][0] == 0 || cover_compare[size][1] == 0) begin
        fail($sformatf("not covered: compare match and mismatch at size %0d", size));
      end
    end
    for (int size = 0; size < NumSizes; size++) begin
      for (int offset = 0; offset < BE_W; offset += 1 << size) begin
        if (cover_offset[size][offset] == 0) begin
          fail($sformatf("not covered: size %0d offset %0d", size, offset));
        end
      end
    end
    if (cover_back_to_back == 0) fail("not covered: back-to-back issue");
    if (cover_back_to_back_out == 0) fail("not covered: back-to-back results");
    if (cover_gap == 0) fail("not covered: issue after a gap");
    if (cover_holes == 0) fail("not covered: operand be with holes");
    if (cover_reset_full == 0) fail("not covered: reset with two operations in flight");
    if (cover_first_after_reset == 0) fail("not covered: issue right after reset");
    if (short_reset && cover_short_reset == 0) fail("not covered: reset pulse between edges");
  endfunction

  initial begin
    phase                   = "reset";
    cycle                   = 0;
    error_count             = 0;
    report_count            = 0;
    issued                  = 0;
    checked                 = 0;
    results_dropped         = 0;
    last_issued             = 1'b0;
    last_out_valid          = 1'b0;
    cover_back_to_back      = 0;
    cover_back_to_back_out  = 0;
    cover_gap               = 0;
    cover_holes             = 0;
    cover_reset_full        = 0;
    cover_first_after_reset = 0;
    cover_short_reset       = 0;
    short_reset             = $test$plusargs("short_reset");
    in_valid                = 1'b0;
    rst_n                   = 1'b0;
    load_literals();
    check_model();
    $display("first random word %h", $urandom);

    repeat (3) drive_idle();
    #2 rst_n = 1'b1;
    repeat (2) drive_idle();

    run_literals();
    drive_idle();
    run_alu_sweep();
    run_opcode_sweep();
    run_swap_sweep();
    run_compare_sweep();
    repeat (5) drive_idle();
    run_unknown_inputs();
    run_random();
    run_reset_streams();

    // Drain, with the watchdog as the bound
    while (expected.size() != 0) drive_idle();
    repeat (4) drive_idle();

    check_coverage();
    $display("%0d operations issued, %0d results checked, %0d dropped by reset, %0d cycles",
             issued, checked, results_dropped, cycle);
    for (int size = 1; size <= 4; size++) begin
      $display("compare at %0d bytes: %0d matches, %0d mismatches", 1 << size,
               cover_compare[size][1], cover_compare[size][0]);
    end
    $display("back-to-back issues %0d, results %0d, issues after a gap %0d, be with holes %0d",
             cover_back_to_back, cover_back_to_back_out, cover_gap, cover_holes);
    $display("resets with two in flight %0d, issues at release %0d, pulses between edges %0d",
             cover_reset_full, cover_first_after_reset, cover_short_reset);
    if (checked + results_dropped != issued) begin
      fail($sformatf("%0d issued, %0d checked and %0d dropped", issued, checked, results_dropped));
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
    end
    $finish;
  end

endmodule
