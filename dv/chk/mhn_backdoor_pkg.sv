// ============================================================================
// mhn_backdoor_pkg.sv : Port class of the RAM backdoors
// ============================================================================

package mhn_backdoor_pkg;

  // Wide enough for any row of an array kept in flops and for every macro
  localparam int BACKDOOR_W = 4096;

  typedef logic [BACKDOOR_W-1:0] backdoor_bits_t;

  // One array, a macro tile or a whole RAM, by row
  virtual class mhn_backdoor_port;
    pure virtual function backdoor_bits_t read(int row);
    pure virtual function void write(int row, backdoor_bits_t row_data);
  endclass

endpackage
