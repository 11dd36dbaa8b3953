// ============================================================================
// mhn_dir_backdoor.sv  Testbench read access to both slice directories
// ============================================================================

// The row RAM and the victim entries are reached by hierarchical name. The
// names below follow the directory unit and are the only place that holds them.
`ifndef MHN_DIR_ROW_RAM
`define MHN_DIR_ROW_RAM u_dir.u_ram
`endif

module mhn_dir_backdoor;

  import mhn_pkg::*;
  import mhn_env_pkg::*;

  class access extends mhn_dir_access;

    task read_row(int slice, int set, output dir_row_t row);
      logic [ROW_W-1:0] raw;
      if (slice == 0) tb_mhn.u_slice0.`MHN_DIR_ROW_RAM.backdoor_read(SET_W'(set), raw);
      else tb_mhn.u_slice1.`MHN_DIR_ROW_RAM.backdoor_read(SET_W'(set), raw);
      row = dir_row_t'(raw);
    endtask

    task read_victim(int slice, int index, output vic_entry_t entry);
`ifdef MHN_VIC_ENTRIES
      if (slice == 0) entry = tb_mhn.u_slice0.`MHN_VIC_ENTRIES[index];
      else entry = tb_mhn.u_slice1.`MHN_VIC_ENTRIES[index];
`else
      entry = '0;
`endif
    endtask

    function bit victims_visible();
`ifdef MHN_VIC_ENTRIES
      return 1'b1;
`else
      return 1'b0;
`endif
    endfunction

  endclass

  initial begin
    access handle;
    handle     = new();
    dir_access = handle;
  end

endmodule
