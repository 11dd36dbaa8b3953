// ============================================================================
// mhn_dir_backdoor.sv  Testbench access to both slice directories
// ============================================================================

// The row RAM, the victim entries and the busy slots are reached by
// hierarchical name. The names below follow the directory unit and are the
// only place that holds them.
`ifndef MHN_DIR_ROW_RAM
`define MHN_DIR_ROW_RAM u_dir
`endif
`ifndef MHN_VIC_ENTRIES
`define MHN_VIC_ENTRIES u_dir.u_vic.entry_q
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

    task read_row(int slice, int set, output dir_row_t row);
      logic [ROW_W-1:0] raw;
      if (slice == 0) tb_mhn.u_slice0.`MHN_DIR_ROW_RAM.backdoor_read(SET_W'(set), raw);
      else tb_mhn.u_slice1.`MHN_DIR_ROW_RAM.backdoor_read(SET_W'(set), raw);
      row = dir_row_t'(raw);
    endtask

    // Never in a cycle with a port access to the same set
    task write_row(int slice, int set, dir_row_t row);
      if (slice == 0) tb_mhn.u_slice0.`MHN_DIR_ROW_RAM.backdoor_write(SET_W'(set), ROW_W'(row));
      else tb_mhn.u_slice1.`MHN_DIR_ROW_RAM.backdoor_write(SET_W'(set), ROW_W'(row));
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

  endclass

  initial begin
    access handle;
    handle     = new();
    dir_access = handle;
  end

endmodule
