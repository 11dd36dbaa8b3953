// ============================================================================
// mhn_dir_row_backdoor.sv : Testbench row access to the directory, by set
// ============================================================================

// The process of the bank that holds the set calls the backdoor of its RAM.
// One process at a time may call the tasks, and not at time 0.
module mhn_dir_row_backdoor
  import mhn_pkg::*;
  import mhn_dir_pkg::*;
();

  set_idx_t             backdoor_set;
  logic     [ROW_W-1:0] backdoor_data;
  int                   backdoor_done;
  event                 backdoor_write_event;
  event                 backdoor_read_event;

  for (genvar bank = 0; bank < NUM_DIR_BANKS; bank++) begin : gen_bank_port
    always @(backdoor_write_event) begin
      if (int'(set_bank(backdoor_set)) == bank) begin
        gen_bank[bank].u_ram.u_backdoor.write_row(int'(set_row(backdoor_set)), backdoor_data);
        backdoor_done++;
      end
    end

    always @(backdoor_read_event) begin
      if (int'(set_bank(backdoor_set)) == bank) begin
        gen_bank[bank].u_ram.u_backdoor.read_row(int'(set_row(backdoor_set)), backdoor_data);
        backdoor_done++;
      end
    end
  end

  task automatic write_row(input set_idx_t set, input logic [ROW_W-1:0] row_data);
    backdoor_set  = set;
    backdoor_data = row_data;
    backdoor_done = 0;
    ->backdoor_write_event;
    wait (backdoor_done == 1);
  endtask

  task automatic read_row(input set_idx_t set, output logic [ROW_W-1:0] row_data);
    backdoor_set  = set;
    backdoor_done = 0;
    ->backdoor_read_event;
    wait (backdoor_done == 1);
    row_data = backdoor_data;
  endtask

endmodule

bind mhn_dir mhn_dir_row_backdoor u_row_backdoor ();
