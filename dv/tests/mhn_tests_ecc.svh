// ============================================================================
// mhn_tests_ecc.svh  Directory errors and purges under traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------

class mhn_ecc_test extends mhn_test;

  localparam int NumCheck = 6;

  int            check_position[ENTRY_DATA_W];
  std::semaphore backdoor_key;

  function new(mhn_env env);
    int position;
    super.new(env);
    backdoor_key = new(1);

    // Codeword position of each data bit: the integers from 3 up that are
    // not powers of two
    position = 3;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      check_position[index] = position;
      position++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Check code, written from the specification
  // --------------------------------------------------------------------------

  function bit [ECC_W-1:0] check_bits(entry_t data);
    bit [ECC_W-1:0] check;
    bit [ENTRY_DATA_W-1:0] bits;
    bits  = ENTRY_DATA_W'(data);
    check = '0;
    for (int index = 0; index < ENTRY_DATA_W; index++) begin
      for (int bit_index = 0; bit_index < NumCheck; bit_index++) begin
        if (check_position[index][bit_index]) check[bit_index] ^= bits[index];
      end
    end
    check[NumCheck] = ^bits ^ ^check[NumCheck-1:0];
    return check;
  endfunction

  function int random_bit();
    return $urandom_range(ENTRY_W - 1, 0);
  endfunction

  // Ways and victim entries of a set, for a failure report
  task show_set(int slice, int set);
    dir_row_t   row;
    vic_entry_t victim;
    row_read(slice, set, row);
    for (int way = 0; way < NUM_WAYS; way++) begin
      mhn_dir_entry entry;
      entry = mhn_scoreboard::decode(row.ways[way].entry.fmt, row.ways[way].entry.sharers);
      mhn_log::info($sformatf(
                    "slice %0d set %0d way %0d: %s %s",
                    slice,
                    set,
                    way,
                    mhn_addr::str(
                        mhn_scoreboard::victim_line(
                            {row.ways[way].entry.tag, set_idx_t'(set)}, slice)
                    ),
                    entry.str()
                    ));
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      mhn_dir_entry entry;
      line_addr_t   line;
      dir_access.read_victim(slice, index, victim);
      line = mhn_scoreboard::victim_line(victim.line, slice);
      if (victim.vstate == VIC_FREE || mhn_addr::set_of(line) != set) continue;
      entry = mhn_scoreboard::decode(victim.fmt, victim.sharers);
      mhn_log::info($sformatf(
                    "slice %0d victim entry %0d: state %0d %s %s",
                    slice,
                    index,
                    victim.vstate,
                    mhn_addr::str(
                        line
                    ),
                    entry.str()
                    ));
    end
  endtask

  function coded_entry_t encode(entry_t data);
    coded_entry_t word;
    word.entry = data;
    word.check = check_bits(data);
    return word;
  endfunction

  // 0 no error, 1 single error, 2 uncorrectable
  function int decode_status(coded_entry_t word);
    bit [ECC_W-1:0] recomputed;
    int             syndrome;
    bit             parity;
    recomputed = check_bits(word.entry);
    syndrome   = int'(word.check[NumCheck-1:0] ^ recomputed[NumCheck-1:0]);
    parity     = ^ENTRY_W'(word);
    if (!parity) return syndrome == 0 ? 0 : 2;
    if ((syndrome & (syndrome - 1)) == 0) return 1;
    foreach (check_position[index]) if (check_position[index] == syndrome) return 1;
    return 2;
  endfunction

  // --------------------------------------------------------------------------
  // Backdoor helpers
  // --------------------------------------------------------------------------

  // Row accesses of concurrent threads, one at a time. A monitor that read
  // a row in the same step as another thread's access was seen to get the
  // row of the other thread's set.
  task row_read(int slice, int set, output dir_row_t row);
    backdoor_key.get();
    dir_access.read_row(slice, set, row);
    backdoor_key.put();
  endtask

  task row_write(int slice, int set, dir_row_t row);
    backdoor_key.get();
    dir_access.write_row(slice, set, row);
    backdoor_key.put();
  endtask

  // Way of a slice's set that holds the line, or -1
  task find_way(int slice, line_addr_t line, output int found);
    dir_row_t row;
    int       set;
    set   = mhn_addr::set_of(line);
    found = -1;
    row_read(slice, set, row);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (row.ways[way].entry.fmt == FMT_INV) continue;
      if (mhn_scoreboard::victim_line(
              {row.ways[way].entry.tag, set_idx_t'(set)}, slice
          ) == line) begin
        found = way;
      end
    end
  endtask

  task read_word(int slice, int set, int way, output coded_entry_t word);
    dir_row_t row;
    row_read(slice, set, row);
    word = row.ways[way];
  endtask

  // Flips the given bits of one way, between clock edges so that no port
  // access of the same cycle is overwritten
  task flip_bits(int slice, int set, int way, int positions[$], output coded_entry_t original,
                 output coded_entry_t corrupted);
    dir_row_t row;
    logic [ENTRY_W-1:0] word;
    @(negedge env.vifs[0].clk);
    backdoor_key.get();
    dir_access.read_row(slice, set, row);
    original = row.ways[way];
    word     = ENTRY_W'(original);
    foreach (positions[index]) word[positions[index]] = ~word[positions[index]];
    corrupted     = coded_entry_t'(word);
    row.ways[way] = corrupted;
    dir_access.write_row(slice, set, row);
    backdoor_key.put();
  endtask

  // Waits until the way no longer holds the corrupted word. After Nudge
  // cycles an I/O ReadOnce of the line makes sure that the row is read.
  task wait_rewrite(int slice, int set, int way, coded_entry_t corrupted, line_addr_t line,
                    output coded_entry_t seen, output int cycles);
    localparam int Nudge = 300;
    localparam int Limit = 4000;
    cycles = 0;
    forever begin
      @(negedge env.vifs[0].clk);
      cycles++;
      read_word(slice, set, way, seen);
      if (seen != corrupted) return;
      if (cycles == Nudge) void'(env.ios[NUM_IO-1].queue_request(REQ_READ_ONCE, line));
      if (cycles > Limit) begin
        mhn_log::error($sformatf(
                       "slice %0d set %0d way %0d still holds the injected word after %0d cycles",
                       slice,
                       set,
                       way,
                       Limit
                       ));
        return;
      end
    end
  endtask

  // Every pointer entry of a slice's sets and victim entries that lists the
  // core, counted and reported
  task count_listing(int slice, int core, string when, output int count);
    dir_row_t   row;
    vic_entry_t victim;
    count = 0;
    for (int set = 0; set < NUM_SETS; set++) begin
      row_read(slice, set, row);
      for (int way = 0; way < NUM_WAYS; way++) begin
        mhn_dir_entry entry;
        if (row.ways[way].entry.fmt inside {FMT_INV, FMT_COARSE}) continue;
        entry = mhn_scoreboard::decode(row.ways[way].entry.fmt, row.ways[way].entry.sharers);
        if (!entry.lists(core)) continue;
        count++;
        if (count <= 8) begin
          mhn_log::error($sformatf(
                         "%s: slice %0d set %0d way %0d %s lists core %0d",
                         when,
                         slice,
                         set,
                         way,
                         entry.str(),
                         core
                         ));
        end
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      mhn_dir_entry entry;
      dir_access.read_victim(slice, index, victim);
      if (victim.vstate != VIC_VALID || victim.fmt inside {FMT_INV, FMT_COARSE}) continue;
      entry = mhn_scoreboard::decode(victim.fmt, victim.sharers);
      if (!entry.lists(core)) continue;
      count++;
      mhn_log::error(
          $sformatf(
          "%s: slice %0d victim entry %0d %s lists core %0d", when, slice, index, entry.str(), core
          ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  // Lines whose entries are built from the holder lists, one holder a round
  // for every line at once: the first holder is granted UC, the second makes
  // SH2, and a fourth makes COARSE
  task build_lines(line_addr_t lines[$], int holders[$][$]);
    localparam int PerCore = 4;
    int rounds;
    rounds = 0;
    foreach (holders[index]) if (holders[index].size() > rounds) rounds = holders[index].size();
    for (int round = 0; round < rounds; round++) begin
      int waiting[$];
      foreach (lines[index]) if (round < holders[index].size()) waiting.push_back(index);

      // A requester may have only a few requests retried at once
      while (waiting.size() != 0) begin
        mhn_core_req handles[$];
        int          issued [int];
        int          later  [$];
        foreach (waiting[position]) begin
          int index;
          int core;
          index = waiting[position];
          core  = holders[index][round];
          if (issued.exists(core) && issued[core] >= PerCore) begin
            later.push_back(index);
            continue;
          end
          issued[core] = issued.exists(core) ? issued[core] + 1 : 1;
          handles.push_back(env.cores[core].queue_request(
                            round == 0 && holders[index].size() == 1 ?
                                REQ_READ_UNIQUE : REQ_READ_SHARED,
                            lines[index]
                            ));
        end
        foreach (handles[index]) begin
          env.wait_done(handles[index]);
          if (handles[index].err != ERR_OK) begin
            mhn_log::error(
                $sformatf(
                "%s of %s failed", handles[index].opcode.name(), mhn_addr::str(handles[index].line)
                ));
          end
        end
        waiting = later;
      end
    end
  endtask

  function void stop_traffic();
    foreach (env.cores[core]) env.cores[core].random_on = 1'b0;
    foreach (env.ios[index]) env.ios[index].random_on = 1'b0;
  endfunction

  // Takes a core offline on both slices and in the testbench
  task mark_offline(int core);
    env.cores[core].go_offline();
    env.rule_check.offline[core] = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, core < 32 ? REG_OFFLINE_LO : REG_OFFLINE_HI, 32'(1 << (core % 32)));
      env.model.set_offline(slice, core, 1'b1);
    end
  endtask

endclass

// ----------------------------------------------------------------------------
// Single and double errors in the directory rows under random traffic
// ----------------------------------------------------------------------------

class test_ecc_traffic extends mhn_ecc_test;
  localparam int RandomCores = 32;
  localparam int PoolSets = 4;
  localparam int SingleErrors = 16;
  localparam int DoublePerSlice = 3;

  typedef struct {
    int slice;
    int set;
    int way;
    int entry;
    bit reported;
  } retired_t;

  line_addr_t fixed_lines    [$];
  retired_t   retired        [$];
  bit         monitor_on;
  int         demoted_errors;
  int         corrected_confirmed;
  int         corrected_gone;
  line_addr_t flipped_lines  [$];
  coded_entry_t flipped_words[$];
  int         retired_checks;

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Lines outside the random pool, in the pool sets, held by cores that send
  // no random traffic: EX, SH2, SH3 and COARSE in each set of each slice
  task build_fixed_lines();
    int holders[$][$];
    int next_core;
    next_core = RandomCores;
    foreach (env.pool_sets[index]) begin
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        for (int kind = 0; kind < 4; kind++) begin
          int list[$];
          for (int holder = 0; holder < kind + 1; holder++) begin
            list.push_back(next_core);
            next_core = next_core == NUM_CORES - 1 ? RandomCores : next_core + 1;
          end
          // Four holders of four different groups
          if (kind == 3) list = '{RandomCores, RandomCores + 5, RandomCores + 10, RandomCores + 15};
          fixed_lines.push_back(fresh_line(slice, env.pool_sets[index]));
          holders.push_back(list);
        end
      end
    end
    build_lines(fixed_lines, holders);
  endtask

  // Retired ways must stay INV while they are retired
  task watch_retired();
    while (monitor_on) begin
      env.wait_cycles(1);
      foreach (retired[index]) begin
        coded_entry_t word;
        if (retired[index].entry < 0 || retired[index].reported) continue;
        read_word(retired[index].slice, retired[index].set, retired[index].way, word);
        retired_checks++;
        if (word.entry.fmt != FMT_INV) begin
          mhn_dir_entry entry;
          entry = mhn_scoreboard::decode(word.entry.fmt, word.entry.sharers);
          mhn_log::error($sformatf(
                         "slice %0d set %0d way %0d is retired (entry %0d) but holds %s %s",
                         retired[index].slice,
                         retired[index].set,
                         retired[index].way,
                         retired[index].entry,
                         mhn_addr::str(
                             mhn_scoreboard::victim_line(
                                 {
                                   word.entry.tag, set_idx_t'(retired[index].set)
                                 },
                                 retired[index].slice)
                         ),
                         entry.str()
                         ));
          show_set(retired[index].slice, retired[index].set);
          retired[index].reported = 1'b1;
        end
      end
    end
  endtask

  // A single error in the way of a fixed line. A double error in a free way
  // of the same row goes with it as a witness: its log entry shows that the
  // row was read after the injection, so that the corrected word did not
  // come from an operation that read the row before.
  task single_error(line_addr_t line, output int outcome);
    dir_row_t                   row;
    logic         [ENTRY_W-1:0] word;
    coded_entry_t               original;
    coded_entry_t               witness_word;
    coded_entry_t               seen;
    int                         slice;
    int                         set;
    int                         way;
    int                         witness;
    int                         cycles;
    int                         first;
    bit           [       31:0] value;
    outcome = -1;
    slice   = mhn_addr::slice_of_line(line);
    set     = mhn_addr::set_of(line);
    find_way(slice, line, way);
    if (way < 0) begin
      mhn_log::error($sformatf("%s is in no way of set %0d", mhn_addr::str(line), set));
      return;
    end

    // Inject between clock edges
    @(negedge env.vifs[0].clk);
    backdoor_key.get();
    dir_access.read_row(slice, set, row);
    witness = -1;
    for (int index = 0; index < NUM_WAYS; index++) begin
      if (index != way && row.ways[index].entry.fmt == FMT_INV) witness = index;
    end
    original = row.ways[way];
    if (decode_status(original) != 0 || original != encode(original.entry)) begin
      mhn_log::error($sformatf(
                     "slice %0d set %0d way %0d held %h before the injection, not a codeword",
                     slice,
                     set,
                     way,
                     original
                     ));
    end
    word = ENTRY_W'(original);
    word[random_bit()] ^= 1'b1;
    row.ways[way] = coded_entry_t'(word);
    if (witness >= 0) begin
      witness_word = row.ways[witness];
      word         = ENTRY_W'(witness_word);
      first        = random_bit();
      word[first] ^= 1'b1;
      word[(first+$urandom_range(ENTRY_W-1, 1))%ENTRY_W] ^= 1'b1;
      row.ways[witness] = coded_entry_t'(word);
    end
    dir_access.write_row(slice, set, row);
    backdoor_key.put();

    wait_rewrite(slice, set, way, row.ways[way], line, seen, cycles);
    if (seen != original) begin
      mhn_log::error($sformatf(
                     "slice %0d set %0d way %0d reads %h after the rewrite, expected %h",
                     slice,
                     set,
                     way,
                     seen,
                     original
                     ));
    end
    outcome = 0;
    if (witness < 0) return;

    // The witness is logged and retired, never the corrected way
    env.wait_cycles(20);
    read_reg(slice, REG_ECC_LOG, value);
    if (!value[31]) begin
      read_word(slice, set, witness, seen);
      if (seen != witness_word) begin
        mhn_log::error($sformatf(
                       "slice %0d set %0d witness way %0d rewritten to %h without a log entry",
                       slice,
                       set,
                       witness,
                       seen
                       ));
      end
      return;
    end
    if (value[26:16] != 11'(set) || value[3:0] != 4'(witness)) begin
      mhn_log::error($sformatf(
                     "ECC_LOG %08h after a single error in set %0d way %0d, witness way %0d",
                     value,
                     set,
                     way,
                     witness
                     ));
      return;
    end
    outcome = 1;
    write_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    for (int entry = 0; entry < NUM_RETIRE; entry++) begin
      read_reg(slice, REG_RETIRE0 + 12'(4 * entry), value);
      if (value[31] && value[26:16] == 11'(set) && value[3:0] == 4'(witness)) begin
        write_reg(slice, REG_RETIRE_FREE, 32'(1 << entry));
        return;
      end
    end
    mhn_log::error($sformatf("witness way %0d of set %0d in no retire entry", witness, set));
  endtask

  task single_errors(output int rewritten, output int confirmed);
    rewritten = 0;
    confirmed = 0;
    for (int count = 0; count < SingleErrors; count++) begin
      line_addr_t line;
      int         outcome;
      line = fixed_lines[$urandom_range(fixed_lines.size()-1, 0)];
      for (int attempt = 0; attempt < 8; attempt++) begin
        single_error(line, outcome);
        if (outcome < 0) break;
        rewritten++;
        if (outcome == 1) break;
      end
      confirmed += outcome == 1;
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      expect_reg(slice, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG after single errors");
      expect_reg(slice, REG_IRQ_STATUS, 32'h18, 0, "ECC_UNCORR and RETIRE_OVF after single errors");
      for (int entry = 0; entry < NUM_RETIRE; entry++) begin
        expect_reg(slice, REG_RETIRE0 + 12'(4 * entry), 32'h8000_0000, 0,
                   "retire entry after single errors");
      end
    end
    if (confirmed < SingleErrors) begin
      mhn_log::error($sformatf(
                     "%0d of %0d single errors confirmed by a witness", confirmed, SingleErrors));
    end
  endtask

  // One double error in a way of a fixed line, which loses that line's entry
  // With reserved set, the way gets a valid codeword of a reserved format
  // instead, which decodes as uncorrectable as well
  task double_error(line_addr_t line, bit reserved, output bit landed);
    coded_entry_t        original;
    coded_entry_t        corrupted;
    coded_entry_t        seen;
    int                  slice;
    int                  set;
    int                  way;
    int                  cycles;
    int                  first;
    int                  second;
    int                  entry;
    bit           [31:0] value;
    landed = 1'b0;
    slice  = mhn_addr::slice_of_line(line);
    set    = mhn_addr::set_of(line);
    find_way(slice, line, way);
    if (way < 0) begin
      mhn_log::error($sformatf("%s is in no way of set %0d", mhn_addr::str(line), set));
      return;
    end
    if (reserved) begin
      int                         positions  [$];
      coded_entry_t               target;
      logic         [ENTRY_W-1:0] difference;
      read_word(slice, set, way, original);
      target           = original;
      target.entry.fmt = fmt_e'($urandom_range(7, 6));
      target           = encode(target.entry);
      difference       = ENTRY_W'(original) ^ ENTRY_W'(target);
      for (int index = 0; index < ENTRY_W; index++) begin
        if (difference[index]) positions.push_back(index);
      end
      flip_bits(slice, set, way, positions, original, corrupted);
      mhn_log::info($sformatf(
                    "slice %0d set %0d way %0d: format %0d written with valid check bits",
                    slice,
                    set,
                    way,
                    target.entry.fmt
                    ));
    end else begin
      first  = random_bit();
      second = (first + $urandom_range(ENTRY_W - 1, 1)) % ENTRY_W;
      flip_bits(slice, set, way, '{first, second}, original, corrupted);
    end
    wait_rewrite(slice, set, way, corrupted, line, seen, cycles);

    // An operation that read the row before the injection can write the old
    // word back over it; the injection is then repeated
    if (seen == original) begin
      mhn_log::info($sformatf("slice %0d set %0d way %0d: injection overwritten", slice, set, way));
      return;
    end
    landed = 1'b1;
    if (decode_status(seen) != 0 || seen.entry.fmt != FMT_INV) begin
      mhn_log::error($sformatf(
                     "slice %0d set %0d way %0d reads %h after a double error, expected INV",
                     slice,
                     set,
                     way,
                     seen
                     ));
    end

    // The log, the interrupt and the retire entry
    env.wait_cycles(20);
    entry = 0;
    foreach (retired[index]) entry += retired[index].slice == slice;
    expect_reg(slice, REG_ECC_LOG, 32'h87ff_000f, {1'b1, 4'h0, 11'(set), 12'h0, 4'(way)},
               "ECC_LOG after a double error");
    expect_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR), 32'(1 << IRQ_ECC_UNCORR),
               "ECC_UNCORR after a double error");
    if (env.vifs[slice].irq_err !== 1'b1) mhn_log::error("irq_err low with ECC_UNCORR enabled");
    expect_reg(slice, REG_RETIRE0 + 12'(4 * entry), 32'h87ff_000f, {
               1'b1, 4'h0, 11'(set), 12'h0, 4'(way)}, $sformatf("RETIRE%0d", entry));
    retired.push_back('{slice, set, way, entry, 1'b0});
    mhn_log::info($sformatf(
                  "slice %0d set %0d way %0d retired in entry %0d, line %s lost",
                  slice,
                  set,
                  way,
                  entry,
                  mhn_addr::str(
                      line
                  )
                  ));

    // The entry of the line is gone, and its holders are no longer tracked
    env.model.line_rec(line).state.set_inv();
    foreach (env.cores[core]) env.cores[core].drop_line(line);

    // Write-one-to-clear drops the interrupt and frees the log
    write_reg(slice, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    read_reg(slice, REG_IRQ_STATUS, value);
    if (value[IRQ_ECC_UNCORR]) mhn_log::error("ECC_UNCORR set after write-one-to-clear");
    expect_reg(slice, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG valid after the status is cleared");
    if (env.vifs[slice].irq_err !== 1'b0)
      mhn_log::error("irq_err high after the status is cleared");
  endtask

  // Every entry corrected ahead of the fill is found again with the content
  // that it held before its flip, in its way or in a victim entry. An entry
  // that a back-invalidation removed meanwhile is only counted.
  task confirm_corrected(int slice, int set);
    foreach (flipped_lines[index]) begin
      coded_entry_t word;
      vic_entry_t   victim;
      int           way;
      int           found;
      find_way(slice, flipped_lines[index], way);
      if (way >= 0) begin
        read_word(slice, set, way, word);
        if (word != flipped_words[index]) begin
          mhn_log::error($sformatf("%s in way %0d holds %h after its correction, expected %h",
                                   mhn_addr::str(flipped_lines[index]), way, word,
                                   flipped_words[index]));
        end else begin
          corrected_confirmed++;
        end
        continue;
      end
      found = -1;
      for (int entry = 0; entry < NUM_VIC; entry++) begin
        dir_access.read_victim(slice, entry, victim);
        if (victim.vstate == VIC_VALID &&
            mhn_scoreboard::victim_line(victim.line, slice) == flipped_lines[index]) begin
          found = entry;
        end
      end
      if (found < 0) begin
        corrected_gone++;
        continue;
      end
      dir_access.read_victim(slice, found, victim);
      if (victim.fmt != flipped_words[index].entry.fmt ||
          victim.sharers != flipped_words[index].entry.sharers) begin
        mhn_log::error($sformatf(
                       "%s demoted to victim entry %0d as format %0d sharers %h, expected %0d %h",
                       mhn_addr::str(flipped_lines[index]),
                       found,
                       victim.fmt,
                       victim.sharers,
                       flipped_words[index].entry.fmt,
                       flipped_words[index].entry.sharers
                       ));
      end else begin
        corrected_confirmed++;
      end
    end
  endtask

  // Fresh lines push the set past its ways, then the retire entries are
  // freed and new misses must find the way again
  task fill_and_free(int slice);
    int sets[$];
    int ways[$];
    foreach (retired[index]) if (retired[index].slice == slice) sets.push_back(retired[index].set);
    foreach (sets[position]) begin
      mhn_core_req handles[$];

      // A single error in each fixed line of the set, so that demotions
      // move entries that were corrected on the way. The ways are found
      // first, because a flipped tag bit can make a way match another
      // fixed line, whose tag differs in a bit or two.
      ways.delete();
      flipped_lines.delete();
      flipped_words.delete();
      foreach (fixed_lines[index]) begin
        int way;
        if (mhn_addr::slice_of_line(
                fixed_lines[index]
            ) != slice || mhn_addr::set_of(
                fixed_lines[index]
            ) != sets[position]) begin
          continue;
        end
        find_way(slice, fixed_lines[index], way);
        if (way >= 0) begin
          ways.push_back(way);
          flipped_lines.push_back(fixed_lines[index]);
        end
      end
      foreach (ways[index]) begin
        coded_entry_t original;
        coded_entry_t corrupted;
        flip_bits(slice, sets[position], ways[index], '{random_bit()}, original, corrupted);
        flipped_words.push_back(original);
        demoted_errors++;
      end
      for (int index = 0; index < NUM_WAYS; index++) begin
        handles.push_back(env.cores[RandomCores+index].queue_request(
                          REQ_READ_UNIQUE, fresh_line(slice, sets[position])));
      end
      foreach (handles[index]) env.wait_done(handles[index]);
      confirm_corrected(slice, sets[position]);
    end
    env.wait_cycles(20);
    expect_reg(slice, REG_ECC_LOG, 32'h8000_0000, 0, "ECC_LOG after the fill");

    // Free every retire entry of the slice
    foreach (retired[index]) begin
      int entry;
      if (retired[index].slice != slice) continue;
      entry                = retired[index].entry;
      retired[index].entry = -1;
      write_reg(slice, REG_RETIRE_FREE, 32'(1 << entry));
      expect_reg(slice, REG_RETIRE0 + 12'(4 * entry), 32'h8000_0000, 0,
                 "retire entry after it is freed");
    end

    // A way back in service is filled once the free ways below it are, as
    // each miss takes the lowest free way
    foreach (retired[index]) begin
      coded_entry_t word;
      int           attempts;
      if (retired[index].slice != slice) continue;
      attempts = 0;
      do begin
        mhn_core_req handle;
        request(RandomCores + NUM_WAYS + attempts % 16, REQ_READ_UNIQUE, fresh_line(
                slice, retired[index].set), handle);
        read_word(slice, retired[index].set, retired[index].way, word);
        attempts++;
      end while (word.entry.fmt == FMT_INV && attempts < retired[index].way + 4);
      if (word.entry.fmt == FMT_INV) begin
        mhn_log::error($sformatf(
                       "slice %0d set %0d way %0d still free after %0d misses in its set",
                       slice,
                       retired[index].set,
                       retired[index].way,
                       attempts
                       ));
      end
    end
  endtask

  task run();
    int rewritten;
    int confirmed;
    int doubles;
    int overwritten;
    boot();
    env.cfg.cores_active = RandomCores;
    if (env.cfg.io_share_pct == 0) env.cfg.io_share_pct = 20;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));
    end
    env.build_pool(PoolSets, 12);
    build_fixed_lines();
    env.start_random(100000);
    env.wait_cycles(500);
    monitor_on = 1'b1;
    fork
      watch_retired();
    join_none

    // Single errors, each corrected and written back
    single_errors(rewritten, confirmed);

    // Double errors, one at a time, in distinct sets of each slice
    doubles     = 0;
    overwritten = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      int done_here;
      done_here = 0;
      for (int set_index = 0; set_index < PoolSets && done_here < DoublePerSlice; set_index++) begin
        line_addr_t line;
        bit         landed;
        // The SH2 line of the set keeps another holder while the test runs
        line = fixed_lines[4*(2*set_index+slice)+1];
        for (int attempt = 0; attempt < 8; attempt++) begin
          double_error(line, done_here == DoublePerSlice - 1, landed);
          if (landed) break;
          overwritten++;
        end
        if (!landed) mhn_log::error($sformatf("no double error landed in %s", mhn_addr::str(line)));
        doubles += landed;
        done_here += landed;
      end
    end

    for (int slice = 0; slice < TB_SLICES; slice++) fill_and_free(slice);
    monitor_on = 1'b0;
    stop_traffic();
    env.wait_quiet();
    env.finish($sformatf(
               "%0d single errors rewritten (%0d confirmed by a witness), %0d double errors retired and freed (%0d injections overwritten), %0d retired-way samples, %0d single errors ahead of demotions (%0d found corrected, %0d no longer tracked)",
               rewritten,
               confirmed,
               doubles,
               overwritten,
               retired_checks,
               demoted_errors,
               corrected_confirmed,
               corrected_gone
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// R2: a purge while victim entries that list the core are draining
// ----------------------------------------------------------------------------

class test_vic_purge_draining extends mhn_ecc_test;
  localparam int Target = 9;
  localparam int FirstHolder = 16;

  // By default every back-invalidation outlasts the purge. With +hold and
  // +hold_step small, they end one after another while the walk passes the set.
  int          purge_set;
  int          hold;
  int          hold_step;
  int unsigned set_purged_cycle;
  int unsigned drained_cycle    [NUM_VIC];

  function new(mhn_env env);
    super.new(env);
    purge_set = 5;
    hold      = 5000;
    hold_step = 0;
    void'($value$plusargs("purge_set=%d", purge_set));
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("hold_step=%d", hold_step));
  endfunction

  task run();
    line_addr_t         lines          [      $];
    int                 holders        [      $] [$];
    mhn_core_req        misses         [      $];
    vic_entry_t         entries_before [NUM_VIC];
    vic_entry_t         entries_after  [NUM_VIC];
    int                 draining       [      $];
    int                 valid          [      $];
    bit          [31:0] status;
    int unsigned        start;
    int                 listing;
    int                 purge_cycles;
    int                 drained_first;
    int                 still_draining;
    int                 rule_index;
    bit                 watching;
    no_backpressure();
    boot();
    if (NUM_VIC != 16) mhn_log::fatal("this test runs on the layout build (16 victim entries)");

    // Every way and victim entry of the set holds SH2(Target, holder)
    for (int index = 0; index < NUM_WAYS + NUM_VIC; index++) begin
      lines.push_back(fresh_line(0, purge_set));
      holders.push_back('{Target, FirstHolder + index});
    end
    build_lines(lines, holders);
    checkpoint();
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(0, index, entries_before[index]);
      if (entries_before[index].vstate != VIC_VALID) begin
        mhn_log::fatal($sformatf("victim entry %0d not valid after the fill", index));
      end
    end

    // The core drops its clean copies without Evict, so every entry still
    // lists it; the other holders' answers to the next snoop are held back
    foreach (lines[index]) env.cores[Target].drop_line(lines[index]);
    rule_index = 0;
    for (int index = 0; index < NUM_VIC; index++) begin
      mhn_dir_entry entry;
      entry = mhn_scoreboard::decode(entries_before[index].fmt, entries_before[index].sharers);
      foreach (entry.pointers[slot]) begin
        if (entry.pointers[slot] == Target) continue;
        env.xbar.add_rule(1'b0, entry.pointers[slot], HOME_NODE_BASE, int'(RSP_SNP_RESP),
                          hold + hold_step * rule_index, 1);
        rule_index++;
      end
    end

    // Misses in the full set start a back-invalidation in every slot
    for (int index = 0; index < NUM_BINV; index++) begin
      misses.push_back(env.cores[FirstHolder+NUM_WAYS+NUM_VIC+index].queue_request(
                       REQ_READ_UNIQUE, fresh_line(0, purge_set)));
    end
    wait_binv_starts(0, NUM_BINV);
    env.wait_cycles(hold_step == 0 ? 100 : 10);
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(0, index, entries_before[index]);
      if (entries_before[index].vstate == VIC_DRAINING) draining.push_back(index);
      else if (entries_before[index].vstate == VIC_VALID) valid.push_back(index);
    end
    if (draining.size() != NUM_BINV || valid.size() != NUM_VIC - NUM_BINV) begin
      mhn_log::error($sformatf(
                     "%0d victim entries draining and %0d valid, expected %0d and %0d",
                     draining.size(),
                     valid.size(),
                     NUM_BINV,
                     NUM_VIC - NUM_BINV
                     ));
    end

    // A draining entry may only drain: it never turns valid with its old
    // line, and its sharers never change. The cycles at which each entry
    // leaves draining and the purge edits the valid entries are kept.
    watching         = 1'b1;
    set_purged_cycle = 0;
    foreach (drained_cycle[index]) drained_cycle[index] = 0;
    fork
      while (watching) begin
        @(negedge env.vifs[0].clk);
        foreach (valid[position]) begin
          vic_entry_t entry;
          dir_access.read_victim(0, valid[position], entry);
          if (set_purged_cycle == 0 && entry.line == entries_before[valid[position]].line &&
              entry.sharers != entries_before[valid[position]].sharers) begin
            set_purged_cycle = mhn_log::cycle;
          end
        end
        foreach (draining[position]) begin
          vic_entry_t entry;
          int         index;
          index = draining[position];
          dir_access.read_victim(0, index, entry);
          if (drained_cycle[index] == 0 &&
              (entry.vstate != VIC_DRAINING || entry.line != entries_before[index].line)) begin
            drained_cycle[index] = mhn_log::cycle;
          end
          if (entry.line != entries_before[index].line) continue;
          if (entry.vstate == VIC_VALID ||
              (entry.vstate == VIC_DRAINING &&
               {entry.fmt, entry.sharers} !=
               {entries_before[index].fmt, entries_before[index].sharers})) begin
            mhn_log::error($sformatf(
                           "draining victim entry %0d of %s rewritten as %0d %0d %h",
                           index,
                           mhn_addr::str(
                               mhn_scoreboard::victim_line(entries_before[index].line, 0)
                           ),
                           entry.vstate,
                           entry.fmt,
                           entry.sharers
                           ));
            entries_before[index].line = ~entries_before[index].line;
          end
        end
      end
    join_none

    // Software order: offline first, then the purge, polled to its end
    mark_offline(Target);
    write_reg(0, REG_PURGE_TARGET, Target);
    write_reg(0, REG_CTRL, 32'h3);
    start = mhn_log::cycle;
    mhn_log::info($sformatf(
                  "purge started, back-invalidations started at %0d to %0d",
                  env.model.binv_start_cycle[0][0],
                  env.model.binv_start_cycle[0][NUM_BINV-1]
                  ));
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 20000) mhn_log::fatal("purge busy after 20000 cycles");
    end while (status[1]);
    purge_cycles = mhn_log::cycle - start;
    if (!status[2]) mhn_log::error("PURGE_DONE clear after the purge");
    if (hold_step == 0 && env.model.binv_in_flight(0) != NUM_BINV) begin
      mhn_log::error(
          $sformatf(
          "only %0d back-invalidations still open when the purge ended", env.model.binv_in_flight(0)
          ));
    end
    env.model.apply_purge(0, Target);
    env.model.apply_purge(1, Target);

    // Valid entries lost the core, draining ones are as they were
    for (int index = 0; index < NUM_VIC; index++)
      dir_access.read_victim(0, index, entries_after[index]);
    still_draining = 0;
    foreach (draining[position]) begin
      int index;
      index = draining[position];
      if (entries_after[index].vstate != VIC_DRAINING ||
          entries_after[index].line != entries_before[index].line) begin
        continue;
      end
      still_draining++;
      if (entries_after[index] != entries_before[index]) begin
        mhn_log::error($sformatf(
                       "draining victim entry %0d changed by the purge: %h, was %h",
                       index,
                       entries_after[index],
                       entries_before[index]
                       ));
      end
    end
    foreach (valid[position]) begin
      mhn_dir_entry entry;
      int           index;
      index = valid[position];
      entry = mhn_scoreboard::decode(entries_after[index].fmt, entries_after[index].sharers);
      if (entries_after[index].line != entries_before[index].line) continue;
      if (entries_after[index].vstate != VIC_VALID || entry.fmt != FMT_SH1 || entry.lists(
              Target
          )) begin
        mhn_log::error($sformatf(
                       "valid victim entry %0d after the purge: state %0d format %s",
                       index,
                       entries_after[index].vstate,
                       entry.str()
                       ));
      end
    end

    // The back-invalidations end normally and the waiting misses go on
    foreach (misses[index]) env.wait_done(misses[index], 20000);
    env.wait_quiet();
    watching = 1'b0;
    env.xbar.rules.delete();
    if (env.model.binv_in_flight(0) != 0)
      mhn_log::error("back-invalidations still open at the end");
    drained_first = 0;
    foreach (draining[position]) begin
      line_addr_t line;
      line = mhn_scoreboard::victim_line(entries_before[draining[position]].line, 0);
      if (env.model.state_of(line).fmt != FMT_INV) begin
        mhn_log::error($sformatf("%s still tracked after its back-invalidation", mhn_addr::str(line)
                       ));
      end
      mhn_log::info($sformatf(
                    "victim entry %0d left draining at %0d",
                    draining[position],
                    drained_cycle[draining[position]]
                    ));
      drained_first += drained_cycle[draining[position]] != 0 &&
          drained_cycle[draining[position]] < set_purged_cycle;
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      count_listing(slice, Target, "after the purge", listing);
    end
    env.finish($sformatf(
               "purge of core %0d in %0d cycles, set %0d edited at %0d, %0d of %0d draining entries freed before it and %0d still draining at the end of the purge",
               Target,
               purge_cycles,
               purge_set,
               set_purged_cycle,
               drained_first,
               draining.size(),
               still_draining
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A core taken offline and purged while the other cores keep running
// ----------------------------------------------------------------------------

class test_purge_live extends mhn_ecc_test;
  localparam int Target = 13;
  localparam int RandomCores = 32;
  localparam int Probes = 16;
  localparam int ProbeSpacing = 20;

  // At least one port access in every four goes to the purge, and each set
  // takes a read and a write; the slack covers the status polling
  localparam int Bound = 4 * 2 * NUM_SETS + 64;

  line_addr_t fixed_lines [$];
  line_addr_t coarse_lines[$];
  line_addr_t probe_lines [$];

  function new(mhn_env env);
    super.new(env);
  endfunction

  // Lines outside the random pool whose entries list the core: EX, SH2,
  // SH3 with the core in the middle slot, and COARSE with its group marked
  task build_fixed_lines();
    int holders[$][$];
    foreach (env.pool_sets[index]) begin
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        line_addr_t line;
        int         other;
        other = RandomCores + (2 * index + slice) % (NUM_CORES - RandomCores - 16);
        line  = fresh_line(slice, env.pool_sets[index]);
        case (index % 4)
          0: holders.push_back('{Target});
          1: holders.push_back('{Target, other});
          2: holders.push_back('{other, Target, other + 1});
          default: begin
            holders.push_back('{Target, other, other + 5, other + 10});
            coarse_lines.push_back(line);
          end
        endcase
        fixed_lines.push_back(line);
      end
    end

    // Probe lines, SH2 with the core, read unique while the bit is written
    for (int index = 0; index < Probes; index++) begin
      probe_lines.push_back(fresh_line(index % TB_SLICES, env.pool_sets[index%env.pool_sets.size()]
                            ));
      holders.push_back('{Target, RandomCores + index});
    end
    fixed_lines = {fixed_lines, probe_lines};
    build_lines(fixed_lines, holders);

    // Clean copies dropped without Evict keep the core listed
    foreach (fixed_lines[index]) env.cores[Target].drop_line(fixed_lines[index]);
  endtask

  // ReadUnique of every probe line, spaced so that their lookups fall on
  // both sides of the offline write, which queueing delays by hundreds of
  // cycles under this load
  task send_probes(ref mhn_core_req handles[$]);
    foreach (probe_lines[index]) begin
      handles.push_back(env.cores[NUM_CORES-1-index].queue_request(
                        REQ_READ_UNIQUE, probe_lines[index]));
      env.wait_cycles(ProbeSpacing);
    end
  endtask

  task run();
    mhn_core            core;
    line_addr_t         held            [        $];
    mhn_core_req        flushes         [        $];
    mhn_core_req        probes          [        $];
    bit          [31:0] status;
    int unsigned        start;
    int unsigned        finish_cycle    [TB_SLICES];
    int unsigned        accepted        [TB_SLICES];
    bit                 busy            [TB_SLICES];
    int                 listing;
    int                 pool_sets;
    int                 pool_lines;
    int                 victims_listing;
    boot();
    env.cfg.cores_active    = RandomCores;
    env.cfg.silent_drop_pct = 0;
    if (env.cfg.io_share_pct == 0) env.cfg.io_share_pct = 20;
    pool_sets  = 8;
    pool_lines = 8;
    void'($value$plusargs("pool_sets=%d", pool_sets));
    void'($value$plusargs("pool_lines=%d", pool_lines));
    env.build_pool(pool_sets, pool_lines);
    build_fixed_lines();
    env.start_random(100000);
    env.wait_cycles(1500);

    // Stop the core, then flush: dirty lines by WriteBackFull, clean by Evict
    core           = env.cores[Target];
    core.random_on = 1'b0;
    start          = mhn_log::cycle;
    while (core.outstanding() != 0) begin
      env.wait_cycles(1);
      if (mhn_log::cycle - start > 20000) mhn_log::fatal("core did not drain its requests");
    end
    foreach (core.lines[line]) held.push_back(line);
    foreach (held[index]) begin
      flushes.push_back(
          core.queue_request(
          core.state_of(held[index]) == CS_M ? REQ_WRITE_BACK_FULL : REQ_EVICT, held[index]));
    end
    foreach (flushes[index]) env.wait_done(flushes[index]);

    // Victim entries that list the core when the purge starts
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int index = 0; index < NUM_VIC; index++) begin
        vic_entry_t   victim;
        mhn_dir_entry entry;
        dir_access.read_victim(slice, index, victim);
        if (victim.vstate != VIC_VALID) continue;
        entry = mhn_scoreboard::decode(victim.fmt, victim.sharers);
        victims_listing += entry.lists(Target);
      end
    end

    // Offline and purge with the other cores still sending
    fork
      send_probes(probes);
    join_none
    env.wait_cycles(ProbeSpacing * Probes / 2);
    mark_offline(Target);
    mhn_log::info("offline written");
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      write_reg(slice, REG_PURGE_TARGET, Target);
      write_reg(slice, REG_CTRL, 32'h3);
      busy[slice]     = 1'b1;
      accepted[slice] = env.req_accepted[slice];
    end
    start = mhn_log::cycle;
    while (busy[0] || busy[1]) begin
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        if (!busy[slice]) continue;
        read_reg(slice, REG_STATUS, status);
        if (status[1]) continue;
        busy[slice]         = 1'b0;
        finish_cycle[slice] = mhn_log::cycle - start;
        accepted[slice]     = env.req_accepted[slice] - accepted[slice];
        if (!status[2]) mhn_log::error($sformatf("slice %0d: PURGE_DONE clear", slice));
        env.model.apply_purge(slice, Target);
      end
      if (mhn_log::cycle - start > 4 * Bound)
        mhn_log::fatal("purge busy past four times its bound");
    end
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      mhn_log::info($sformatf(
                    "slice %0d: purge took %0d cycles (bound %0d), %0d requests accepted meanwhile",
                    slice,
                    finish_cycle[slice],
                    Bound,
                    accepted[slice]
                    ));
      if (finish_cycle[slice] > Bound) begin
        mhn_log::error(
            $sformatf(
            "slice %0d: purge took %0d cycles, bound %0d", slice, finish_cycle[slice], Bound));
      end
      if (accepted[slice] == 0)
        mhn_log::error($sformatf("slice %0d: no traffic during the purge", slice));
    end

    // Traffic goes on a while, then drains
    foreach (probes[index]) begin
      env.wait_done(probes[index]);
      mhn_log::info($sformatf(
                    "probe %0d issued at %0d, done at %0d",
                    index,
                    probes[index].issue_cycle,
                    probes[index].done_cycle
                    ));
    end
    env.wait_cycles(500);
    stop_traffic();
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      count_listing(slice, Target, "after the purge", listing);
    end
    foreach (coarse_lines[index]) begin
      mhn_dir_entry entry;
      entry = env.model.state_of(coarse_lines[index]);
      if (entry.fmt != FMT_COARSE || !entry.groups[Target/4]) begin
        mhn_log::error($sformatf(
                       "%s is %s in the model, expected COARSE with group %0d",
                       mhn_addr::str(
                           coarse_lines[index]
                       ),
                       entry.str(),
                       Target / 4
                       ));
      end
    end
    env.finish($sformatf(
               "core %0d purged in %0d and %0d cycles (bound %0d) under traffic, %0d lines flushed, %0d victim entries listed it, %0d flows crossed the offline write",
               Target,
               finish_cycle[0],
               finish_cycle[1],
               Bound,
               held.size(),
               victims_listing,
               env.model.offline_races
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A purge that reads rows with single and double errors
// ----------------------------------------------------------------------------

class test_purge_ecc extends mhn_ecc_test;
  localparam int Target = 30;
  localparam int QuietSets = 12;
  localparam int RandomCores = 24;

  function new(mhn_env env);
    super.new(env);
  endfunction

  task run();
    line_addr_t         lines      [$];
    int                 holders    [$] [$];
    int                 sets       [$];
    line_addr_t         broken;
    int                 broken_way;
    int                 ways       [$];
    bit          [31:0] status;
    int unsigned        start;
    int                 listing;
    int                 injected;
    int                 residual;
    boot();
    env.cfg.cores_active = RandomCores;
    write_reg(0, REG_IRQ_ENABLE, 32'(1 << IRQ_ECC_UNCORR));

    // Lines of slice 0 in sets that the random traffic does not use, each
    // listing the core in one pointer format or COARSE
    env.build_pool(4, 8);
    for (int index = 0; index < QuietSets; index++) begin
      int set;
      set = (env.pool_sets[0] + 97 * (index + 1)) % NUM_SETS;
      foreach (env.pool_sets[position])
      if (env.pool_sets[position] == set) set = (set + 1) % NUM_SETS;
      sets.push_back(set);
      for (int kind = 0; kind < 4; kind++) begin
        lines.push_back(fresh_line(0, set));
        case (kind)
          0: holders.push_back('{Target});
          1: holders.push_back('{Target, 40 + index});
          2: holders.push_back('{40 + index, Target, 52 + (index % 12)});
          default: holders.push_back('{Target, 40 + index, 44 + index % 8, 60 + index % 4});
        endcase
      end
    end
    build_lines(lines, holders);
    foreach (lines[index]) env.cores[Target].drop_line(lines[index]);
    env.start_random(100000);
    env.wait_cycles(500);

    // One single error in the way of every line, and a double error in the
    // SH2 line of the middle set, which the purge will lose
    broken = lines[4*(QuietSets/2)+1];
    foreach (lines[index]) begin
      int way;
      find_way(0, lines[index], way);
      if (way < 0)
        mhn_log::fatal($sformatf("%s is in no way of its set", mhn_addr::str(lines[index])));
      ways.push_back(way);
    end
    foreach (lines[index]) begin
      coded_entry_t original;
      coded_entry_t corrupted;
      int           first;
      first = random_bit();
      if (lines[index] == broken) begin
        broken_way = ways[index];
        flip_bits(0, mhn_addr::set_of(lines[index]), ways[index],
                  '{first, (first + $urandom_range(ENTRY_W - 1, 1)) % ENTRY_W}, original,
                  corrupted);
      end else begin
        flip_bits(0, mhn_addr::set_of(lines[index]), ways[index], '{first}, original, corrupted);
      end
      injected++;
    end

    // Offline and purge, with the random traffic still running elsewhere
    mark_offline(Target);
    write_reg(0, REG_PURGE_TARGET, Target);
    write_reg(0, REG_CTRL, 32'h3);
    start = mhn_log::cycle;
    do begin
      read_reg(0, REG_STATUS, status);
      if (mhn_log::cycle - start > 40000) mhn_log::fatal("purge busy after 40000 cycles");
    end while (status[1]);
    if (!status[2]) mhn_log::error("PURGE_DONE clear after the purge");
    env.model.apply_purge(0, Target);
    env.model.apply_purge(1, Target);

    // The purge logged and retired the double error only
    expect_reg(0, REG_ECC_LOG, 32'h87ff_000f, {
               1'b1, 4'h0, 11'(mhn_addr::set_of(broken)), 12'h0, 4'(broken_way)},
               "ECC_LOG after the purge");
    expect_reg(0, REG_RETIRE0, 32'h87ff_000f, {
               1'b1, 4'h0, 11'(mhn_addr::set_of(broken)), 12'h0, 4'(broken_way)},
               "RETIRE0 after the purge");
    expect_reg(0, REG_RETIRE0 + 12'h4, 32'h8000_0000, 0, "RETIRE1 after the purge");
    if (env.vifs[0].irq_err !== 1'b1) mhn_log::error("irq_err low after the purge logged an error");
    env.model.line_rec(broken).state.set_inv();
    foreach (env.cores[core]) env.cores[core].drop_line(broken);

    // Every row that the purge wrote holds codewords only
    foreach (sets[position]) begin
      dir_row_t row;
      row_read(0, sets[position], row);
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (decode_status(row.ways[way]) != 0) begin
          residual++;
          mhn_log::error($sformatf(
                         "set %0d way %0d holds %h after the purge, not a codeword",
                         sets[position],
                         way,
                         row.ways[way]
                         ));
        end
      end
    end

    write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
    stop_traffic();
    env.wait_quiet();
    count_listing(0, Target, "after the purge", listing);
    env.finish($sformatf(
               "purge of core %0d over %0d rows with %0d injected errors, one uncorrectable",
               Target,
               QuietSets,
               injected
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// A retired way while its set fills up, one request at a time
// ----------------------------------------------------------------------------

class test_ecc_retire_fill extends mhn_ecc_test;
  localparam int Set = 300 % NUM_SETS;
  localparam int Broken = 2;
  localparam int Before = 4;
  localparam int Fill = 20;
  localparam int Evicted[3] = '{0, 3, 1};

  function new(mhn_env env);
    super.new(env);
  endfunction

  function int count_open(mhn_core_req handles[$]);
    int count;
    count = 0;
    foreach (handles[index]) count += !handles[index].done;
    return count;
  endfunction

  // Ways in use and valid victim entries of the set
  task occupancy(output int ways, output int victims);
    dir_row_t   row;
    vic_entry_t victim;
    ways    = 0;
    victims = 0;
    row_read(0, Set, row);
    for (int way = 0; way < NUM_WAYS; way++) ways += row.ways[way].entry.fmt != FMT_INV;
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(0, index, victim);
      if (victim.vstate != VIC_FREE && mhn_addr::set_of(
              mhn_scoreboard::victim_line(victim.line, 0)
          ) == Set) begin
        victims++;
      end
    end
  endtask

  task run();
    line_addr_t   lines     [$];
    coded_entry_t original;
    coded_entry_t corrupted;
    coded_entry_t word;
    int           ways;
    int           victims;
    boot();
    no_backpressure();

    // With +reuse, retire entry 0 is first taken by another set and freed
    if ($test$plusargs("reuse")) begin
      read_unique(50, fresh_line(0, Set + 1));
      flip_bits(0, Set + 1, 0, '{2, 7}, original, corrupted);
      read_unique(51, fresh_line(0, Set + 1));
      env.wait_cycles(20);
      expect_reg(0, REG_RETIRE0, 32'h87ff_000f, {1'b1, 4'h0, 11'(Set + 1), 12'h0, 4'd0},
                 "RETIRE0 after the first double error");
      write_reg(0, REG_IRQ_STATUS, 32'(1 << IRQ_ECC_UNCORR));
      write_reg(0, REG_RETIRE_FREE, 32'h1);
      env.model.line_rec(env.pool[env.pool.size()-2]).state.set_inv();
      env.cores[50].drop_line(env.pool[env.pool.size()-2]);
    end

    // Ways 0 to 3 in use, then two bits of way 2 and a miss that reads them
    for (int index = 0; index < Before; index++) begin
      lines.push_back(fresh_line(0, Set));
      read_unique(1 + index, lines[index]);
    end
    flip_bits(0, Set, Broken, '{1, 9}, original, corrupted);
    read_unique(10, fresh_line(0, Set));
    env.wait_cycles(20);
    expect_reg(0, REG_RETIRE0, 32'h87ff_000f, {1'b1, 4'h0, 11'(Set), 12'h0, 4'(Broken)},
               "RETIRE0 after the double error");
    env.model.line_rec(lines[Broken]).state.set_inv();
    env.cores[1+Broken].drop_line(lines[Broken]);

    // With +burst, the misses are sent together and the retired way is
    // sampled in every cycle until they are done
    if ($test$plusargs("burst")) begin
      mhn_core_req handles[$];
      for (int index = 0; index < Fill; index++) begin
        handles.push_back(env.cores[11+index].queue_request(REQ_READ_UNIQUE, fresh_line(0, Set)));
      end

      // With +evict, the first lines leave their ways while the misses run
      if ($test$plusargs("evict")) begin
        env.wait_cycles(30);
        foreach (lines[index]) begin
          if (index == Broken) continue;
          handles.push_back(env.cores[1+index].queue_request(REQ_EVICT, lines[index]));
          env.wait_cycles(7);
        end
      end
      while (count_open(
          handles
      ) != 0) begin
        @(negedge env.vifs[0].clk);
        read_word(0, Set, Broken, word);
        if (word.entry.fmt != FMT_INV) begin
          mhn_log::error(
              $sformatf(
              "burst of %0d misses: retired way %0d holds format %0d", Fill, Broken, word.entry.fmt
              ));
          show_set(0, Set);
          break;
        end
      end
      foreach (handles[index]) env.wait_done(handles[index]);
      checkpoint();
      env.finish($sformatf("burst of %0d misses in a set with retired way %0d", Fill, Broken));
    end

    // Each miss takes the lowest free way that is not retired, and demotes
    // only when the 15 ways in service are full
    for (int index = 0; index < Fill; index++) begin
      // With +corrected, every miss reads a row that holds a single error
      if ($test$plusargs("corrected")) begin
        flip_bits(0, Set, index % 2 == 0 ? 0 : 3, '{random_bit()}, original, corrupted);
      end
      read_unique(11 + index, fresh_line(0, Set));
      env.wait_cycles(10);
      read_word(0, Set, Broken, word);
      occupancy(ways, victims);
      if (word.entry.fmt != FMT_INV) begin
        mhn_log::error(
            $sformatf("miss %0d: retired way %0d holds format %0d", index, Broken, word.entry.fmt));
      end
      if (victims != 0 && ways < NUM_WAYS - 1) begin
        mhn_log::error($sformatf(
                       "miss %0d: %0d victim entries of the set with only %0d ways in use",
                       index,
                       victims,
                       ways
                       ));
      end
    end

    // Evicts empty ways below and above the retired one, and each is
    // refilled from a victim entry of the set
    foreach (Evicted[position]) begin
      dir_row_t    row;
      mhn_core_req handle;
      line_addr_t  line;
      int          owner;
      int          way;
      way = Evicted[position];
      row_read(0, Set, row);
      if (row.ways[way].entry.fmt != FMT_EX) begin
        mhn_log::error($sformatf(
                       "way %0d holds format %0d before its Evict", way, row.ways[way].entry.fmt));
        continue;
      end
      line  = mhn_scoreboard::victim_line({row.ways[way].entry.tag, set_idx_t'(Set)}, 0);
      owner = int'(row.ways[way].entry.sharers[5:0]);
      request(owner, REQ_EVICT, line, handle);
      env.wait_cycles(10);
      read_word(0, Set, Broken, word);
      occupancy(ways, victims);
      if (word.entry.fmt != FMT_INV) begin
        mhn_log::error(
            $sformatf(
            "Evict from way %0d: retired way %0d holds format %0d", way, Broken, word.entry.fmt));
      end
      read_word(0, Set, way, word);
      if (word.entry.fmt == FMT_INV && victims != 0) begin
        mhn_log::error(
            $sformatf(
            "Evict from way %0d: way left INV with %0d victim entries of the set", way, victims));
      end
    end

    // Freed, the way takes the next miss
    write_reg(0, REG_RETIRE_FREE, 32'h1);
    read_unique(40, fresh_line(0, Set));
    env.wait_cycles(10);
    read_word(0, Set, Broken, word);
    if (word.entry.fmt == FMT_INV) mhn_log::error("freed way still INV after the next miss");
    checkpoint();
    occupancy(ways, victims);
    env.finish($sformatf(
               "retired way %0d of set %0d, %0d ways and %0d victim entries in use at the end",
               Broken,
               Set,
               ways,
               victims
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Purge of a way that a held CompAck still locks
// ----------------------------------------------------------------------------

class test_purge_locked_way extends mhn_ecc_test;
  localparam int Target = 11;
  localparam int FirstHolder = 20;
  localparam int FirstProber = 44;
  localparam int AckMargin = 200;

  // The CompAck of the target's read is held on the mesh for this many
  // cycles, which must cover both purges and the misses that follow them
  int          ack_hold;

  int          purge_set   [TB_SLICES];
  line_addr_t  locked_line [TB_SLICES];
  int          locked_way  [TB_SLICES];
  line_addr_t  demoted_line[TB_SLICES];
  int          victim_index[TB_SLICES];
  int unsigned ack_due;
  bit          watching;
  int          refill_seen;

  function new(mhn_env env);
    super.new(env);
    ack_hold = 10000;
    void'($value$plusargs("ack_hold=%d", ack_hold));
  endfunction

  function bit lock_held();
    return mhn_log::cycle + AckMargin < ack_due;
  endfunction

  task expect_lock_held(string when);
    if (!lock_held()) begin
      mhn_log::fatal($sformatf(
                     "CompAck due at %0d, too close at cycle %0d %s (raise +ack_hold)",
                     ack_due,
                     mhn_log::cycle,
                     when
                     ));
    end
  endtask

  // Victim entry of the slice that holds the line, or -1
  task find_victim(int slice, line_addr_t line, output int found);
    vic_entry_t entry;
    found = -1;
    for (int index = 0; index < NUM_VIC; index++) begin
      dir_access.read_victim(slice, index, entry);
      if (entry.vstate != VIC_FREE && mhn_scoreboard::victim_line(entry.line, slice) == line) begin
        found = index;
      end
    end
  endtask

  // Fills the set with lines of other cores, then the target's read of a new
  // line demotes one of them and takes its way
  task build_set(int slice);
    line_addr_t  lines  [$];
    int          holders[$] [$];
    line_addr_t  held   [$];
    mhn_core_req handle;
    for (int index = 0; index < NUM_WAYS; index++) begin
      lines.push_back(fresh_line(slice, purge_set[slice]));
      holders.push_back('{FirstHolder + index});
    end
    build_lines(lines, holders);

    locked_line[slice] = fresh_line(slice, purge_set[slice]);
    env.xbar.add_rule(1'b0, Target, HOME_NODE_BASE + slice, int'(RSP_COMP_ACK), ack_hold, 1);
    handle = env.cores[Target].queue_request(REQ_READ_UNIQUE, locked_line[slice]);
    env.wait_done(handle);
    expect_grant(handle, ST_UC);
    if (slice == 0 || handle.done_cycle + ack_hold < ack_due)
      ack_due = handle.done_cycle + ack_hold;

    find_way(slice, locked_line[slice], locked_way[slice]);
    if (locked_way[slice] < 0) begin
      show_set(slice, purge_set[slice]);
      mhn_log::fatal($sformatf(
                     "slice %0d: %s of core %0d is in no way of set %0d",
                     slice,
                     mhn_addr::str(
                         locked_line[slice]
                     ),
                     Target,
                     purge_set[slice]
                     ));
    end
    held.delete();
    foreach (lines[index]) begin
      int found;
      find_victim(slice, lines[index], found);
      if (found >= 0) begin
        held.push_back(lines[index]);
        victim_index[slice] = found;
      end
    end
    if (held.size() != 1) begin
      show_set(slice, purge_set[slice]);
      mhn_log::fatal($sformatf(
                     "slice %0d: %0d victim entries in set %0d after %0d lines, expected 1",
                     slice,
                     held.size(),
                     purge_set[slice],
                     NUM_WAYS + 1
                     ));
    end
    demoted_line[slice] = held[0];
  endtask

  // The locked way stays INV until the CompAck is due, sampled every cycle
  task watch_locked_ways();
    while (watching) begin
      @(negedge env.vifs[0].clk);
      if (!lock_held()) break;
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        dir_row_t row;
        row_read(slice, purge_set[slice], row);
        if (row.ways[locked_way[slice]].entry.fmt == FMT_EX && mhn_scoreboard::victim_line(
                {row.ways[locked_way[slice]].entry.tag, set_idx_t'(purge_set[slice])}, slice
            ) == locked_line[slice]) begin
          continue;
        end
        if (row.ways[locked_way[slice]].entry.fmt != FMT_INV && refill_seen < 4) begin
          refill_seen++;
          mhn_log::error($sformatf(
                         "slice %0d set %0d way %0d holds %s while the CompAck of %s is held",
                         slice,
                         purge_set[slice],
                         locked_way[slice],
                         mhn_addr::str(
                             mhn_scoreboard::victim_line(
                                 {
                                   row.ways[locked_way[slice]].entry.tag,
                                   set_idx_t'(purge_set[slice])
                                 },
                                 slice)
                         ),
                         mhn_addr::str(
                             locked_line[slice]
                         )
                         ));
        end
      end
    end
  endtask

  task purge_both(output int cycles);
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
        if (mhn_log::cycle - start > 30000) mhn_log::fatal("purge busy after 30000 cycles");
      end while (status[1]);
      if (!status[2])
        mhn_log::error($sformatf("slice %0d: PURGE_DONE clear after the purge", slice));
    end
    cycles = mhn_log::cycle - start;
  endtask

  // Only the locked way changes: it becomes INV, the other ways, the PLRU
  // and the victim entry are as before
  task check_purged_row(int slice, dir_row_t row_before, vic_entry_t victim_before);
    dir_row_t   row_after;
    vic_entry_t victim_after;
    row_read(slice, purge_set[slice], row_after);
    dir_access.read_victim(slice, victim_index[slice], victim_after);
    if (row_after.ways[locked_way[slice]].entry.fmt != FMT_INV) begin
      mhn_log::error($sformatf(
                     "slice %0d: locked way %0d of set %0d not INV after the purge",
                     slice,
                     locked_way[slice],
                     purge_set[slice]
                     ));
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (way == locked_way[slice] || row_after.ways[way] == row_before.ways[way]) continue;
      mhn_log::error(
          $sformatf(
          "slice %0d: way %0d of set %0d changed by the purge", slice, way, purge_set[slice]));
    end
    if (row_after.plru != row_before.plru) begin
      mhn_log::error($sformatf(
                     "slice %0d: PLRU of set %0d changed from %h to %h with no refill",
                     slice,
                     purge_set[slice],
                     row_before.plru,
                     row_after.plru
                     ));
    end
    if (victim_after != victim_before) begin
      mhn_log::error($sformatf(
                     "slice %0d: victim entry %0d of %s changed from %h to %h by the purge",
                     slice,
                     victim_index[slice],
                     mhn_addr::str(
                         demoted_line[slice]
                     ),
                     victim_before,
                     victim_after
                     ));
    end
  endtask

  // Replacement walk over the set's PLRU tree in heap order, with every way
  // but the excluded one eligible. Only a child that covers one way can have
  // no eligible way below it.
  function int plru_way(logic [PLRU_W-1:0] plru, int excluded);
    int node;
    int first;
    int span;
    node  = 0;
    first = 0;
    span  = NUM_WAYS;
    while (span > 1) begin
      bit upper;
      upper = plru[node];
      if (span == 2 && first + int'(upper) == excluded) upper = !upper;
      node  = 2 * node + (upper ? 2 : 1);
      span  = span / 2;
      first = upper ? first + span : first;
    end
    return first;
  endfunction

  // A miss of another core lands in a way and where the victim line is
  task probe(int slice, int core, output line_addr_t line, output int way, output int victim);
    mhn_core_req handle;
    line   = fresh_line(slice, purge_set[slice]);
    handle = env.cores[core].queue_request(REQ_READ_UNIQUE, line);
    env.wait_done(handle);
    expect_grant(handle, ST_UC);
    find_way(slice, line, way);
    find_victim(slice, demoted_line[slice], victim);
  endtask

  task run();
    dir_row_t   rows_before   [TB_SLICES];
    vic_entry_t victims_before[TB_SLICES];
    line_addr_t probe_line;
    int         probe_way;
    int         victim_now;
    int         purge_cycles;
    int         listing;
    int         total_listing;
    no_backpressure();
    boot();

    // Line A of the target locked in a way of set S, beside a victim entry
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      purge_set[slice] = $urandom_range(NUM_SETS - 1, 0);
      build_set(slice);
      mhn_log::info($sformatf(
                    "slice %0d: %s in way %0d of set %0d, %s in victim entry %0d",
                    slice,
                    mhn_addr::str(
                        locked_line[slice]
                    ),
                    locked_way[slice],
                    purge_set[slice],
                    mhn_addr::str(
                        demoted_line[slice]
                    ),
                    victim_index[slice]
                    ));
    end

    // Silent drop and offline with both CompAcks still on the mesh
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      env.cores[Target].drop_line(locked_line[slice]);
    end
    mark_offline(Target);
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      row_read(slice, purge_set[slice], rows_before[slice]);
      dir_access.read_victim(slice, victim_index[slice], victims_before[slice]);
    end
    expect_lock_held("before the purge");

    watching    = 1'b1;
    refill_seen = 0;
    fork
      watch_locked_ways();
    join_none
    purge_both(purge_cycles);
    for (int slice = 0; slice < TB_SLICES; slice++) env.model.apply_purge(slice, Target);
    expect_lock_held("after the purge");
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      check_purged_row(slice, rows_before[slice], victims_before[slice]);
    end

    // A miss while the lock is held demotes the PLRU eligible way instead
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      dir_row_t   row;
      int         expected_way;
      line_addr_t displaced;
      int         displaced_entry;
      row_read(slice, purge_set[slice], row);
      expected_way = plru_way(row.plru, locked_way[slice]);
      displaced = mhn_scoreboard::victim_line({row.ways[expected_way].entry.tag,
                                               set_idx_t'(purge_set[slice])}, slice);
      probe(slice, FirstProber + slice, probe_line, probe_way, victim_now);
      find_victim(slice, displaced, displaced_entry);
      if (probe_way != expected_way || displaced_entry < 0) begin
        mhn_log::error($sformatf(
                       "slice %0d: miss %s in way %0d, expected PLRU way %0d with %s demoted (victim entry %0d)",
                       slice,
                       mhn_addr::str(
                           probe_line
                       ),
                       probe_way,
                       expected_way,
                       mhn_addr::str(
                           displaced
                       ),
                       displaced_entry
                       ));
      end
      mhn_log::info($sformatf(
                    "slice %0d: miss %s during the lock in way %0d",
                    slice,
                    mhn_addr::str(
                        probe_line
                    ),
                    probe_way
                    ));
      if (probe_way < 0 || probe_way == locked_way[slice]) begin
        show_set(slice, purge_set[slice]);
        mhn_log::error($sformatf(
                       "slice %0d: miss %s in way %0d during the lock of way %0d",
                       slice,
                       mhn_addr::str(
                           probe_line
                       ),
                       probe_way,
                       locked_way[slice]
                       ));
      end
      if (victim_now != victim_index[slice]) begin
        mhn_log::error($sformatf(
                       "slice %0d: %s in victim entry %0d, was %0d",
                       slice,
                       mhn_addr::str(
                           demoted_line[slice]
                       ),
                       victim_now,
                       victim_index[slice]
                       ));
      end
    end
    expect_lock_held("after the misses");
    watching = 1'b0;

    // Once the CompAck is in, the way is the set's only free way
    while (mhn_log::cycle < ack_due + AckMargin) env.wait_cycles(1);
    env.wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      probe(slice, FirstProber + TB_SLICES + slice, probe_line, probe_way, victim_now);
      mhn_log::info($sformatf(
                    "slice %0d: miss %s after the CompAck in way %0d",
                    slice,
                    mhn_addr::str(
                        probe_line
                    ),
                    probe_way
                    ));
      if (probe_way != locked_way[slice]) begin
        show_set(slice, purge_set[slice]);
        mhn_log::error($sformatf(
                       "slice %0d: miss %s after the CompAck in way %0d, expected free way %0d",
                       slice,
                       mhn_addr::str(
                           probe_line
                       ),
                       probe_way,
                       locked_way[slice]
                       ));
      end
      if (victim_now != victim_index[slice]) begin
        mhn_log::error($sformatf(
                       "slice %0d: %s in victim entry %0d after the CompAck, was %0d",
                       slice,
                       mhn_addr::str(
                           demoted_line[slice]
                       ),
                       victim_now,
                       victim_index[slice]
                       ));
      end
    end

    checkpoint();
    total_listing = 0;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      count_listing(slice, Target, "after the purge", listing);
      total_listing += listing;
    end
    env.finish($sformatf(
               "purge of core %0d in %0d cycles with its CompAcks held %0d cycles, sets %0d and %0d, %0d entries still list it",
               Target,
               purge_cycles,
               ack_hold,
               purge_set[0],
               purge_set[1],
               total_listing
               ));
  endtask
endclass

// ----------------------------------------------------------------------------
// Selection by +test=NAME
// ----------------------------------------------------------------------------

function automatic mhn_test mhn_ecc_test_create(string name, mhn_env env);
  test_ecc_traffic        traffic_test;
  test_vic_purge_draining draining_test;
  test_purge_live         live_test;
  test_purge_ecc          purge_ecc_test;
  test_ecc_retire_fill    retire_fill_test;
  test_purge_locked_way   locked_way_test;
  case (name)
    "ecc_traffic": begin
      traffic_test = new(env);
      return traffic_test;
    end
    "vic_purge_draining": begin
      draining_test = new(env);
      return draining_test;
    end
    "purge_live": begin
      live_test = new(env);
      return live_test;
    end
    "purge_ecc": begin
      purge_ecc_test = new(env);
      return purge_ecc_test;
    end
    "ecc_retire_fill": begin
      retire_fill_test = new(env);
      return retire_fill_test;
    end
    "purge_locked_way": begin
      locked_way_test = new(env);
      return locked_way_test;
    end
    default: return null;
  endcase
endfunction
