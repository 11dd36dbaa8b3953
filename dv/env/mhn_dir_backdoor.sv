// ============================================================================
// mhn_dir_backdoor.sv  Testbench access to both slice directories
// ============================================================================

// The directory rows, the victim entries and the busy slots are reached by
// hierarchical name. The names below follow the directory unit and its bound
// row backdoor, and are the only place that holds them.
`ifndef MHN_DIR_ROWS
`define MHN_DIR_ROWS u_dir.u_row_backdoor
`endif
`ifndef MHN_VIC_ENTRIES
`define MHN_VIC_ENTRIES u_dir.u_vic.entry_q
`endif
`ifndef MHN_COH_CHK
`define MHN_COH_CHK u_dir.u_mhn_coh_chk
`endif
`ifndef MHN_BINV_BUSY
`define MHN_BINV_BUSY u_dir.binv_dir_busy
`endif

module mhn_dir_backdoor;

  import mhn_pkg::*;
  import mhn_flow_pkg::*;
  import mhn_if_pkg::*;
  import mhn_env_pkg::*;

  class access extends mhn_dir_access;

    // Row accesses of concurrent threads go one at a time. The backdoor
    // tasks of a directory share their address register, so a second caller
    // in the same step would get the row of the first caller's set.
    std::semaphore key;
    int            callers;

    function new();
      key     = new(1);
      callers = 0;
    endfunction

    task enter();
      key.get();
      callers++;
      if (callers != 1) $error("row backdoor entered by %0d callers at once", callers);
    endtask

    function void leave();
      callers--;
      key.put();
    endfunction

    task read_row(int slice, int set, output dir_row_t row);
      logic [ROW_W-1:0] raw;
      enter();
      if (slice == 0) tb_mhn.u_slice0.`MHN_DIR_ROWS.read_row(SET_W'(set), raw);
      else tb_mhn.u_slice1.`MHN_DIR_ROWS.read_row(SET_W'(set), raw);
      row = dir_row_t'(raw);
      leave();
    endtask

    // Never in a cycle with a port access to the same set
    task write_row(int slice, int set, dir_row_t row);
      enter();
      if (slice == 0) tb_mhn.u_slice0.`MHN_DIR_ROWS.write_row(SET_W'(set), ROW_W'(row));
      else tb_mhn.u_slice1.`MHN_DIR_ROWS.write_row(SET_W'(set), ROW_W'(row));
      leave();
    endtask

    task read_victim(int slice, int index, output vic_entry_t entry);
      if (slice == 0) entry = tb_mhn.u_slice0.`MHN_VIC_ENTRIES[index];
      else entry = tb_mhn.u_slice1.`MHN_VIC_ENTRIES[index];
    endtask

    // Read only for the slot high-water mark of the overflow test
    function int binv_busy_count(int slice);
      logic [NUM_BINV-1:0] busy;
      if (slice == 0) busy = tb_mhn.u_slice0.`MHN_BINV_BUSY;
      else busy = tb_mhn.u_slice1.`MHN_BINV_BUSY;
      return $countones(busy);
    endfunction

    function bit [23:0] axi_attributes(int slice);
      if (slice == 0) begin
        return {tb_mhn.u_slice0.m_axi_awlock, tb_mhn.u_slice0.m_axi_awcache,
                tb_mhn.u_slice0.m_axi_awprot, tb_mhn.u_slice0.m_axi_awqos,
                tb_mhn.u_slice0.m_axi_arlock, tb_mhn.u_slice0.m_axi_arcache,
                tb_mhn.u_slice0.m_axi_arprot, tb_mhn.u_slice0.m_axi_arqos};
      end
      return {tb_mhn.u_slice1.m_axi_awlock, tb_mhn.u_slice1.m_axi_awcache,
              tb_mhn.u_slice1.m_axi_awprot, tb_mhn.u_slice1.m_axi_awqos,
              tb_mhn.u_slice1.m_axi_arlock, tb_mhn.u_slice1.m_axi_arcache,
              tb_mhn.u_slice1.m_axi_arprot, tb_mhn.u_slice1.m_axi_arqos};
    endfunction

    function void lost_entries(int slice, output lost_entry_t entries[$]);
      entries.delete();
      if (slice == 0) begin
        foreach (tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index]) begin
          lost_entry_t entry;
          entry.cycle         = tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].cycle;
          entry.set           = tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].set;
          entry.way           = tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].way;
          entry.held_at_read  = tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].held_at_read;
          entry.held_at_pulse = tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].held_at_pulse;
          entry.held_since_accept =
              tb_mhn.u_slice0.`MHN_COH_CHK.lost_log[index].held_since_accept;
          entries.push_back(entry);
        end
      end else begin
        foreach (tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index]) begin
          lost_entry_t entry;
          entry.cycle         = tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].cycle;
          entry.set           = tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].set;
          entry.way           = tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].way;
          entry.held_at_read  = tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].held_at_read;
          entry.held_at_pulse = tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].held_at_pulse;
          entry.held_since_accept =
              tb_mhn.u_slice1.`MHN_COH_CHK.lost_log[index].held_since_accept;
          entries.push_back(entry);
        end
      end
    endfunction

    function void reinstall_holds(int slice, output int ack_parks, output int trk_parks,
                                  output int waits);
      if (slice == 0) begin
        ack_parks = tb_mhn.u_slice0.`MHN_COH_CHK.park_ack_reinstall;
        trk_parks = tb_mhn.u_slice0.`MHN_COH_CHK.park_trk_reinstall;
        waits     = tb_mhn.u_slice0.`MHN_COH_CHK.wait_reinstall;
      end else begin
        ack_parks = tb_mhn.u_slice1.`MHN_COH_CHK.park_ack_reinstall;
        trk_parks = tb_mhn.u_slice1.`MHN_COH_CHK.park_trk_reinstall;
        waits     = tb_mhn.u_slice1.`MHN_COH_CHK.wait_reinstall;
      end
    endfunction

  endclass

  initial begin
    access handle;
    handle     = new();
    dir_access = handle;
  end

endmodule
