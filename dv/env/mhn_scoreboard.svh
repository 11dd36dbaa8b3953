// ============================================================================
// mhn_scoreboard.svh  Data, ownership and directory checks
// ============================================================================

// Lost-entry pulse of a slice, with the lock that named the way at the row
// read, at the pulse, and in any cycle since the operation was accepted
// (lock index, or -1)
typedef struct {
  int unsigned cycle;
  int          set;
  int          way;
  int          held_at_read;
  int          held_at_pulse;
  int          held_since_accept;
} lost_entry_t;

// Directory contents as the slices hold them, filled by the backdoor module
virtual class mhn_dir_access;
  pure virtual task read_row(int slice, int set, output dir_row_t row);
  pure virtual task write_row(int slice, int set, dir_row_t row);
  pure virtual task read_victim(int slice, int index, output vic_entry_t entry);
  pure virtual function int binv_busy_count(int slice);
  pure virtual function void lost_entries(int slice, output lost_entry_t entries[$]);
  pure virtual function void reinstall_holds(int slice, output int ack_parks, output int trk_parks,
                                             output int waits);
  // AXI outputs that the testbench leaves unconnected: {awlock, awcache,
  // awprot, awqos, arlock, arcache, arprot, arqos}
  virtual function bit [23:0] axi_attributes(int slice);
    return '0;
  endfunction
endclass

mhn_dir_access dir_access;

typedef struct {
  int unsigned cycle;
  line_data_t  value;
} value_change_t;

class mhn_scoreboard;

  mhn_core       cores             [  NUM_CORES];
  mhn_model      model;
  line_data_t    latest_value      [line_addr_t];
  bit            lost_lines        [line_addr_t];
  int unsigned   writer_of         [line_addr_t];
  value_change_t history           [line_addr_t] [$];
  int unsigned   value_count;

  int unsigned   reads_checked;
  int unsigned   once_checked;
  int unsigned   stash_reads_checked;
  int unsigned   io_writes_seen;
  int unsigned   stores_seen;
  int unsigned   ownership_checks;
  int unsigned   directory_checks;
  int unsigned   lines_compared;
  int unsigned   silent_binv_lines;
  int unsigned   victim_lines_seen;

  function void clear();
    lost_lines.delete();
    latest_value.delete();
    writer_of.delete();
    history.delete();
  endfunction

  function line_data_t latest(line_addr_t line);
    if (latest_value.exists(line)) return latest_value[line];
    return initial_line_value(line);
  endfunction

  function line_data_t new_value(int core, line_addr_t line);
    line_data_t value;
    value_count++;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = $urandom();
    end
    value[31:0] = {8'(core), 24'(value_count)};
    return value;
  endfunction

  function void on_store(int core, line_addr_t line, line_data_t value);
    value_change_t change;
    latest_value[line] = value;
    writer_of[line]    = core;
    stores_seen++;
    change.cycle = mhn_log::cycle;
    change.value = value;
    history[line].push_back(change);
  endfunction

  // An I/O write takes effect when the home sends its Comp, or earlier when
  // the next request of the line is answered first. Both follow every snoop
  // response of the write, so no core can store to the line later.
  function void on_io_write(int node, line_addr_t line, line_data_t data, bit [63:0] be);
    line_data_t merged;
    merged = latest(line);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (be[byte_index]) merged[byte_index*8+:8] = data[byte_index*8+:8];
    end
    io_writes_seen++;
    on_store(node, line, merged);
  endfunction

  // ReadOnce is a snapshot: its data must be the line's value at issue or a
  // value written between issue and the second CompData flit
  function void check_once(int node, line_addr_t line, line_data_t data, int unsigned issue_cycle);
    line_data_t at_issue;
    line_data_t last;
    bit         matched;
    reads_checked++;
    once_checked++;
    at_issue = initial_line_value(line);
    matched  = 1'b0;
    if (history.exists(line)) begin
      value_change_t changes[$];
      changes = history[line];
      foreach (changes[index]) begin
        if (changes[index].cycle <= issue_cycle) at_issue = changes[index].value;
        else if (changes[index].value == data) matched = 1'b1;
      end
    end
    if (data == at_issue) matched = 1'b1;
    if (!matched) begin
      int word;
      last = latest(line);
      for (word = 0; word < 16; word++) if (data[word*32+:32] != at_issue[word*32+:32]) break;
      mhn_log::error($sformatf(
                     "stale data: io %0d ReadOnce of %s issued at %0d, word %0d is %08h, value at issue %08h, last write %08h",
                     node,
                     mhn_addr::str(
                         line
                     ),
                     issue_cycle,
                     word,
                     data[word*32+:32],
                     at_issue[word*32+:32],
                     last[word*32+:32]
                     ));
    end
  endfunction

  function void check_read(int core, line_addr_t line, line_data_t data, int source,
                           req_op_e opcode);
    check_value(core, line, data, source, opcode.name());
  endfunction

  // CompData of an accepted stash is the target's read of the line
  function void check_stash_read(int core, line_addr_t line, line_data_t data, int source);
    stash_reads_checked++;
    check_value(core, line, data, source, "stash");
  endfunction

  function void check_value(int core, line_addr_t line, line_data_t data, int source,
                            string what);
    line_data_t expected;
    reads_checked++;
    expected = latest(line);
    if (data != expected) begin
      int word;
      for (word = 0; word < 16; word++) if (data[word*32+:32] != expected[word*32+:32]) break;
      mhn_log::error($sformatf(
                     "stale data: core %0d %s of %s from node %0d, word %0d is %08h, last write %08h",
                     core,
                     what,
                     mhn_addr::str(
                         line
                     ),
                     source,
                     word,
                     data[word*32+:32],
                     expected[word*32+:32]
                     ));
    end
  endfunction

  // One writer or only readers
  function void on_state_change(line_addr_t line);
    int writers;
    int readers;
    ownership_checks++;
    writers = 0;
    readers = 0;
    foreach (cores[core]) begin
      if (cores[core] == null) continue;
      case (cores[core].state_of(
          line
      ))
        CS_E, CS_M: writers++;
        CS_S: readers++;
        default: ;
      endcase
    end
    if (writers > 1 || (writers == 1 && readers > 0)) begin
      mhn_log::error(
          $sformatf(
          "ownership: %s has %0d writers and %0d readers", mhn_addr::str(line), writers, readers));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Quiescent checks
  // --------------------------------------------------------------------------

  // Cached copies equal the last write, and memory does where no core is dirty
  function void check_values(mhn_axi_mem memories[TB_SLICES]);
    bit dirty[line_addr_t];
    foreach (cores[core]) begin
      foreach (cores[core].lines[line]) begin
        if (cores[core].lines[line].data != latest(line)) begin
          mhn_log::error($sformatf(
                         "stale copy: core %0d holds %s in %s with old data",
                         core,
                         mhn_addr::str(
                             line
                         ),
                         cores[core].lines[line].state.name()
                         ));
        end
        if (cores[core].lines[line].state == CS_M) dirty[line] = 1'b1;
      end
    end
    // Lines whose memory write failed on purpose are left out
    foreach (latest_value[line]) begin
      if (!dirty.exists(line) && !lost_lines.exists(line)) begin
        if (memories[mhn_addr::slice_of_line(line)].peek(line) != latest(line)) begin
          mhn_log::error($sformatf(
                         "memory: %s holds old data with no dirty copy", mhn_addr::str(line)));
        end
      end
    end
  endfunction

  static function line_addr_t victim_line(line_t key, int slice);
    bit [47:0] pa;
    pa        = '0;
    pa[47:11] = key;
    pa[10:6]  = 5'(slice ^ mhn_addr::fold_upper(pa));
    return pa[47:6];
  endfunction

  static function mhn_dir_entry decode(fmt_e fmt, sharers_t sharers);
    mhn_dir_entry entry;
    entry     = new();
    entry.fmt = fmt;
    case (fmt)
      FMT_EX, FMT_SH1: entry.pointers.push_back(int'(sharers[5:0]));
      FMT_SH2: begin
        entry.pointers.push_back(int'(sharers[5:0]));
        entry.pointers.push_back(int'(sharers[11:6]));
      end
      FMT_SH3: begin
        entry.pointers.push_back(int'(sharers[5:0]));
        entry.pointers.push_back(int'(sharers[11:6]));
        entry.pointers.push_back(int'(sharers[17:12]));
      end
      FMT_COARSE: entry.groups = sharers[15:0];
      default: ;
    endcase
    return entry;
  endfunction

  // Every cached line is tracked once, as a superset of its holders, and
  // the slice directory equals the model. The sets are every set that the
  // test touched; the victim entries are read whole.
  task check_directory(int slice, int sets[$]);
    mhn_dir_entry found  [line_addr_t];
    string        place  [line_addr_t];
    dir_row_t     row;
    vic_entry_t   victim;

    if (dir_access == null) begin
      mhn_log::error("directory check: no backdoor");
      return;
    end
    directory_checks++;

    foreach (sets[position]) begin
      dir_access.read_row(slice, sets[position], row);
      for (int way = 0; way < NUM_WAYS; way++) begin
        entry_t     stored;
        line_addr_t line;
        stored = row.ways[way].entry;
        if (stored.fmt == FMT_INV) continue;
        line = victim_line({stored.tag, set_idx_t'(sets[position])}, slice);
        if (!(stored.fmt inside {FMT_EX, FMT_SH1, FMT_SH2, FMT_SH3, FMT_COARSE})) begin
          mhn_log::error($sformatf(
                         "directory: slice %0d set %0d way %0d format %0d",
                         slice,
                         sets[position],
                         way,
                         stored.fmt
                         ));
          continue;
        end
        if (found.exists(line)) begin
          mhn_log::error($sformatf(
                         "directory: %s in %s and in way %0d", mhn_addr::str(line), place[line], way
                         ));
        end
        found[line] = decode(stored.fmt, stored.sharers);
        place[line] = $sformatf("set %0d way %0d", sets[position], way);
      end
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      line_addr_t line;
      dir_access.read_victim(slice, index, victim);
      if (victim.vstate == VIC_FREE) continue;
      line = victim_line(victim.line, slice);
      if (victim.vstate != VIC_VALID) begin
        mhn_log::error($sformatf(
                       "directory: slice %0d victim entry %0d for %s in state %0d at a quiet point",
                       slice,
                       index,
                       mhn_addr::str(
                           line
                       ),
                       victim.vstate
                       ));
      end
      if (!(victim.fmt inside {FMT_EX, FMT_SH1, FMT_SH2, FMT_SH3, FMT_COARSE})) begin
        mhn_log::error($sformatf(
                       "directory: slice %0d victim entry %0d format %0d", slice, index, victim.fmt
                       ));
        continue;
      end
      if (found.exists(line)) begin
        mhn_log::error(
            $sformatf(
            "directory: %s in %s and in victim entry %0d", mhn_addr::str(line), place[line], index
            ));
      end
      found[line] = decode(victim.fmt, victim.sharers);
      place[line] = $sformatf("victim %0d", index);
      victim_lines_seen++;
    end

    // Slice against the model
    foreach (found[line]) begin
      mhn_dir_entry expected;
      expected = model.state_of(line);
      lines_compared++;
      if (!found[line].same_as(expected)) begin
        mhn_log::error($sformatf(
                       "directory: slice %0d %s holds %s at %s, model %s",
                       slice,
                       mhn_addr::str(
                           line
                       ),
                       found[line].str(),
                       place[line],
                       expected.str()
                       ));
      end
    end
    foreach (model.lines[line]) begin
      int holders[$];
      bit any_online;
      if (mhn_addr::slice_of_line(line) != slice || found.exists(line)) continue;

      // A back-invalidation whose every target is offline sends no snoop,
      // so the ports never show it
      model.lines[line].state.holders(holders);
      any_online = 1'b0;
      foreach (holders[index]) if (!model.offline[slice][holders[index]]) any_online = 1'b1;
      if (model.lines[line].state.fmt != FMT_INV && holders.size() != 0 && !any_online) begin
        silent_binv_lines++;
        continue;
      end
      if (model.lines[line].state.fmt != FMT_INV) begin
        mhn_log::error($sformatf(
                       "directory: slice %0d lost %s, model %s",
                       slice,
                       mhn_addr::str(
                           line
                       ),
                       model.lines[line].state.str()
                       ));
      end
    end

    // Caches against the slice
    foreach (cores[core]) begin
      foreach (cores[core].lines[line]) begin
        cache_state_e state;
        if (mhn_addr::slice_of_line(line) != slice) continue;
        state = cores[core].lines[line].state;
        if (!found.exists(line) || !found[line].covers(core)) begin
          mhn_log::error($sformatf(
                         "directory: core %0d holds %s in %s, slice tracks %s",
                         core,
                         mhn_addr::str(
                             line
                         ),
                         state.name(),
                         found.exists(
                             line
                         ) ? found[line].str() : "nothing"
                         ));
        end else if (state inside {CS_E, CS_M} && found[line].fmt != FMT_EX) begin
          mhn_log::error($sformatf(
                         "directory: core %0d holds %s in %s, slice tracks %s",
                         core,
                         mhn_addr::str(
                             line
                         ),
                         state.name(),
                         found[line].str()
                         ));
        end
      end
    end
  endtask

endclass
