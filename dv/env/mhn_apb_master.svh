// ============================================================================
// mhn_apb_master.svh  APB4 master of one slice
// ============================================================================

class mhn_apb_master;

  int                 slice;
  virtual mhn_port_if vif;
  int unsigned        transfers;
  int                 wait_limit = 64;

  function new(int slice, virtual mhn_port_if vif);
    this.slice = slice;
    this.vif   = vif;
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // PPROT is ignored by the slice. Every transfer drives a value that
  // changes with the address, so that no access runs with it tied to 0.
  function bit [2:0] protection(bit [APB_ADDR_W-1:0] addr);
    return 3'(addr[4:2]) ^ 3'b101;
  endfunction

  // Setup phase from the next falling edge, access phase one cycle later
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int waited;
    @(negedge vif.clk);
    access(write, addr, wdata, rdata, slverr, waited);
    if (waited != 0)
      mhn_log::error($sformatf("apb %0d: %0d wait states at %h", slice, waited, addr));
  endtask

  // Setup phase from now, access phase from the falling edge after the next
  // rising edge. Wait states are counted, not judged.
  task access(bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr, output int waited);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : '0;
    vif.pstrb   = write ? 4'hf : 4'h0;
    vif.pprot   = protection(addr);
    @(posedge vif.clk);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited      = 0;
    forever begin
      @(posedge vif.clk);
      if ($isunknown(vif.pready)) begin
        mhn_log::error($sformatf("apb %0d: PREADY unknown in an access phase at %h", slice, addr));
      end
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited > wait_limit) begin
        mhn_log::fatal($sformatf("apb %0d: PREADY low for %0d cycles at %h", slice, waited, addr));
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    idle();
    transfers++;
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit        slverr;
    transfer(1'b1, addr, data, unused, slverr);
    if (slverr) mhn_log::error($sformatf("apb %0d: PSLVERR on write of %h", slice, addr));
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr);
    if (slverr) mhn_log::error($sformatf("apb %0d: PSLVERR on read of %h", slice, addr));
  endtask

  // Write with chosen byte strobes, no wait state allowed
  task write_strobed(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strobe);
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b1;
    vif.paddr   = addr;
    vif.pwdata  = data;
    vif.pstrb   = strobe;
    vif.pprot   = protection(addr);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    @(posedge vif.clk);
    if (!vif.pready)
      mhn_log::error($sformatf("apb %0d: wait state on strobed write of %h", slice, addr));
    if (vif.pslverr)
      mhn_log::error($sformatf("apb %0d: PSLVERR on strobed write of %h", slice, addr));
    while (!vif.pready) @(posedge vif.clk);
    @(negedge vif.clk);
    idle();
    transfers++;
  endtask

endclass
