// ============================================================================
// mhn_dir_row_backdoor.sv : Testbench row access to the directory, by set
// ============================================================================

// Each bank gets a port object that reaches the backdoor of its RAM by
// hierarchical name, so that a set is read or written in zero time.
module mhn_dir_row_backdoor
  import mhn_pkg::*;
  import mhn_dir_pkg::*;
  import mhn_backdoor_pkg::*;
();

  mhn_backdoor_port bank_port[NUM_DIR_BANKS];

  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_bank_port
    class bank_ram_port extends mhn_backdoor_port;
      virtual function backdoor_bits_t read(int row);
        return backdoor_bits_t'(gen_bank[bank].u_ram.u_backdoor.read_row(row));
      endfunction
      virtual function void write(int row, backdoor_bits_t row_data);
        gen_bank[bank].u_ram.u_backdoor.write_row(row, row_data[ROW_W-1:0]);
      endfunction
    endclass

    initial begin
      bank_ram_port handle;
      handle          = new();
      bank_port[bank] = handle;
    end
  end

  function automatic mhn_backdoor_port port_of(set_idx_t set);
    if (bank_port[set_bank(set)] == null) $fatal(1, "%m: called before the bank ports were made");
    return bank_port[set_bank(set)];
  endfunction

  function automatic logic [ROW_W-1:0] read_row(set_idx_t set);
    return ROW_W'(port_of(set).read(int'(set_row(set))));
  endfunction

  function automatic void write_row(set_idx_t set, logic [ROW_W-1:0] row_data);
    port_of(set).write(int'(set_row(set)), BACKDOOR_W'(row_data));
  endfunction

endmodule

bind mhn_dir mhn_dir_row_backdoor u_row_backdoor ();
