// ============================================================================
// mhn_axi_mem.svh  AXI4 memory model of one slice
// ============================================================================

typedef struct {
  int          id;
  line_addr_t  line;
  int unsigned due;
  int          beat;
  line_data_t  data;
  bit [1:0]    resp;
  bit [3:0]    beat_resp;
} axi_read_t;

typedef struct {
  int         id;
  line_addr_t line;
} axi_write_t;

typedef struct {
  bit [255:0] data;
  bit [31:0]  strb;
  bit         last;
} axi_beat_t;

typedef struct {
  int          id;
  line_addr_t  line;
  bit [1:0]    resp;
  int unsigned due;
} axi_bresp_t;

class mhn_axi_mem;

  int                       slice;
  mhn_cfg                   cfg;
  virtual mhn_port_if       vif;

  line_data_t               contents              [line_addr_t];
  bit                 [1:0] read_error            [line_addr_t];
  bit                 [1:0] write_error           [line_addr_t];
  // RRESP of each beat ({second, first}), in place of read_error
  bit                 [3:0] read_beat_error       [line_addr_t];
  bit                       hold_reads;

  axi_read_t                reads                 [          $];
  axi_write_t               writes                [          $];
  axi_beat_t                beats                 [          $];
  axi_bresp_t               bresps                [          $];
  int                       r_current;
  int                       b_current;

  // Statistics
  int unsigned              reads_accepted;
  int unsigned              r_beats_taken;
  int unsigned              writes_done;
  int unsigned              read_errors;
  int unsigned              write_errors;
  int unsigned              stray_bresps;
  int unsigned              first_ar_cycle;
  int unsigned              last_ar_cycle;
  line_addr_t               last_ar_line;
  int unsigned              outstanding_reads_max;
  int unsigned              writes_to             [line_addr_t];

  // Per line: AW handshakes, B handshakes and the last BRESP
  int unsigned              aw_count              [line_addr_t];
  int unsigned              b_count               [line_addr_t];
  bit                 [1:0] last_bresp            [line_addr_t];

  function new(int slice, mhn_cfg cfg, virtual mhn_port_if vif);
    this.slice = slice;
    this.cfg   = cfg;
    this.vif   = vif;
    r_current  = -1;
    b_current  = -1;
  endfunction

  // In-flight transfers are dropped by reset, and memory returns to its
  // initial contents because the caches lose their dirty lines
  function void clear();
    contents.delete();
    reads.delete();
    writes.delete();
    beats.delete();
    bresps.delete();
    r_current  = -1;
    b_current  = -1;
    hold_reads = 1'b0;
    aw_count.delete();
    b_count.delete();
    last_bresp.delete();
  endfunction

  function int unsigned writes_of(line_addr_t line);
    return aw_count.exists(line) ? aw_count[line] : 0;
  endfunction

  function int unsigned bresps_of(line_addr_t line);
    return b_count.exists(line) ? b_count[line] : 0;
  endfunction

  function line_data_t peek(line_addr_t line);
    if (contents.exists(line)) return contents[line];
    return initial_line_value(line);
  endfunction

  function bit busy();
    return reads.size() != 0 || writes.size() != 0 || beats.size() != 0 || bresps.size() != 0;
  endfunction

  function void check_burst(string channel, bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst);
    if (addr[5:0] != 0 || len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      mhn_log::error(
          $sformatf(
          "axi %0d: %s addr %h len %0d size %0d burst %0d", slice, channel, addr, len, size, burst
          ));
    end
    if (mhn_addr::slice_of(addr) != slice) begin
      mhn_log::error(
          $sformatf(
          "axi %0d: %s to %h, a line of slice %0d", slice, channel, addr, mhn_addr::slice_of(addr)
          ));
    end
  endfunction

  // B handshake at the clock edge, taken first so that a BRESP is known
  // before a Comp in the same cycle is checked
  function bit sample_b();
    line_addr_t line;
    if (!(vif.bvalid && vif.bready)) return 1'b0;
    line             = bresps[b_current].line;
    last_bresp[line] = bresps[b_current].resp;
    if (b_count.exists(line)) b_count[line]++;
    else b_count[line] = 1;
    bresps.delete(b_current);
    b_current = -1;
    return 1'b1;
  endfunction

  // Other handshakes at the clock edge
  function bit sample ();
    bit moved;
    moved = 1'b0;

    if (vif.arvalid && vif.arready) begin
      axi_read_t read;
      check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      read.id   = vif.arid;
      read.line = vif.araddr[47:6];
      read.due  = mhn_log::cycle + cfg.mem_delay();
      read.beat = 0;
      read.data = peek(read.line);
      read.resp = read_error.exists(read.line) ? read_error[read.line] : AXI_RESP_OKAY;
      read.beat_resp = read_beat_error.exists(read.line) ? read_beat_error[read.line] :
          {read.resp, read.resp};
      foreach (reads[index]) begin
        if (reads[index].id == read.id) begin
          mhn_log::error($sformatf("axi %0d: ARID %0d reused before its last beat", slice, read.id
                         ));
        end
      end
      reads.push_back(read);
      mhn_log::debug($sformatf("axi %0d: AR id %0d %s", slice, read.id, mhn_addr::str(read.line)));
      reads_accepted++;
      if (read.beat_resp != {2{AXI_RESP_OKAY}}) read_errors++;
      if (reads_accepted == 1) first_ar_cycle = mhn_log::cycle;
      last_ar_cycle = mhn_log::cycle;
      last_ar_line  = read.line;
      if (reads.size() > outstanding_reads_max) outstanding_reads_max = reads.size();
      moved = 1'b1;
    end

    if (vif.rvalid && vif.rready) begin
      r_beats_taken++;
      reads[r_current].beat++;
      if (reads[r_current].beat == 2) reads.delete(r_current);
      r_current = -1;
      moved     = 1'b1;
    end

    if (vif.awvalid && vif.awready) begin
      axi_write_t write;
      check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      write.id   = vif.awid;
      write.line = vif.awaddr[47:6];
      writes.push_back(write);
      if (aw_count.exists(write.line)) aw_count[write.line]++;
      else aw_count[write.line] = 1;
      moved = 1'b1;
    end

    if (vif.wvalid && vif.wready) begin
      axi_beat_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      beats.push_back(beat);
      moved = 1'b1;
    end


    // A write lands when its address and both beats are in
    while (writes.size() != 0 && beats.size() >= 2) begin
      axi_write_t write;
      axi_bresp_t response;
      line_data_t value;
      write = writes.pop_front();
      if (beats[0].last || !beats[1].last) begin
        mhn_log::error($sformatf("axi %0d: WLAST out of place for AWID %0d", slice, write.id));
      end
      value = peek(write.line);
      for (int beat = 0; beat < 2; beat++) begin
        for (int byte_index = 0; byte_index < 32; byte_index++) begin
          if (beats[beat].strb[byte_index]) begin
            value[beat*256+byte_index*8+:8] = beats[beat].data[byte_index*8+:8];
          end
        end
      end
      void'(beats.pop_front());
      void'(beats.pop_front());
      response.id   = write.id;
      response.line = write.line;
      response.resp = write_error.exists(write.line) ? write_error[write.line] : AXI_RESP_OKAY;
      response.due  = mhn_log::cycle + $urandom_range(cfg.bresp_latency_max, cfg.bresp_latency_min);
      if (response.resp inside {AXI_RESP_OKAY, AXI_RESP_EXOKAY}) contents[write.line] = value;
      else write_errors++;
      if (writes_to.exists(write.line)) writes_to[write.line]++;
      else writes_to[write.line] = 1;
      bresps.push_back(response);
      writes_done++;
    end
    return moved;
  endfunction

  // A B response whose ID has no write outstanding, due at once
  function void inject_bresp(int id, bit [1:0] resp);
    axi_bresp_t response;
    response.id   = id;
    response.line = '1;
    response.resp = resp;
    response.due  = mhn_log::cycle;
    bresps.push_back(response);
    stray_bresps++;
  endfunction

  // Outputs for the next cycle
  function void drive();
    vif.arready = !cfg.chance(cfg.axi_stall_pct);
    vif.awready = !cfg.chance(cfg.axi_stall_pct);
    vif.wready  = !cfg.chance(cfg.axi_stall_pct);

    // R: the oldest beat of each ID is a candidate, and IDs may interleave
    if (r_current < 0 && !hold_reads) begin
      int candidates[$];
      bit seen_id[int];
      foreach (reads[index]) begin
        if (seen_id.exists(reads[index].id)) continue;
        seen_id[reads[index].id] = 1'b1;
        if (reads[index].due <= mhn_log::cycle) candidates.push_back(index);
      end
      if (candidates.size() != 0 && !cfg.chance(cfg.axi_stall_pct)) begin
        if (cfg.chance(cfg.r_interleave_pct)) begin
          r_current = candidates[$urandom_range(candidates.size()-1, 0)];
        end else begin
          r_current = candidates[0];
        end
      end
    end
    if (r_current >= 0) begin
      vif.rvalid = 1'b1;
      vif.rid    = AXI_ID_W'(reads[r_current].id);
      vif.rdata  = reads[r_current].data[reads[r_current].beat*256+:256];
      vif.rresp  = reads[r_current].beat_resp[reads[r_current].beat*2+:2];
      vif.rlast  = reads[r_current].beat == 1;
    end else begin
      vif.rvalid = 1'b0;
      vif.rid    = '0;
      vif.rdata  = '0;
      vif.rresp  = '0;
      vif.rlast  = 1'b0;
    end

    // B in order per ID
    if (b_current < 0) begin
      bit seen_id[int];
      foreach (bresps[index]) begin
        if (seen_id.exists(bresps[index].id)) continue;
        seen_id[bresps[index].id] = 1'b1;
        if (bresps[index].due <= mhn_log::cycle && !cfg.chance(cfg.axi_stall_pct)) begin
          b_current = index;
          break;
        end
      end
    end
    if (b_current >= 0) begin
      vif.bvalid = 1'b1;
      vif.bid    = AXI_ID_W'(bresps[b_current].id);
      vif.bresp  = bresps[b_current].resp;
    end else begin
      vif.bvalid = 1'b0;
      vif.bid    = '0;
      vif.bresp  = '0;
    end
  endfunction

  function void drive_reset();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
  endfunction

endclass
