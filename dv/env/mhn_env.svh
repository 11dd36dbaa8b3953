// ============================================================================
// mhn_env.svh  Top-level environment of the two-slice testbench
// ============================================================================

class mhn_env;

  mhn_cfg             cfg;
  virtual mhn_port_if vifs                [TB_SLICES];
  mhn_req_check       rule_check;
  mhn_xbar            xbar;
  mhn_core            cores               [NUM_CORES];
  mhn_io              ios                 [   NUM_IO];
  mhn_axi_mem         mems                [TB_SLICES];
  mhn_apb_master      apbs                [TB_SLICES];
  mhn_model           model;
  mhn_scoreboard      sb;

  line_addr_t         pool                [        $];
  int                 pool_sets           [        $];
  bit                 touched_sets        [TB_SLICES][int];

  bit                 in_reset;
  bit                 running;
  int unsigned        last_progress;
  int unsigned        last_handshake;
  int unsigned        reset_release_cycle;

  // Flits presented on the slice inputs
  bit                 req_busy            [TB_SLICES];
  req_flit_t          req_now             [TB_SLICES];
  bit                 rsp_busy            [TB_SLICES];
  rsp_flit_t          rsp_now             [TB_SLICES];
  bit                 dat_busy            [TB_SLICES];
  bit                 req_taken           [TB_SLICES];
  dat_flit_t          dat_now             [TB_SLICES];

  // Measurements
  int unsigned        req_accepted        [TB_SLICES];
  int unsigned        retry_acks          [TB_SLICES];
  int unsigned        snoops_sent         [TB_SLICES];
  int unsigned        credit_grants       [TB_SLICES];
  int unsigned        last_req_cycle      [TB_SLICES];
  line_addr_t         last_req_line       [TB_SLICES];
  int unsigned        first_arvalid_cycle [TB_SLICES];
  bit                 arvalid_before      [TB_SLICES];
  int unsigned        req_open_cycle      [TB_SLICES];
  bit                 req_open_seen       [TB_SLICES];
  int unsigned        irq_seen            [TB_SLICES];
  int unsigned        max_request_age;
  bit                 binv_monitor;

  // DAT out of a slice held not ready by a test
  bit                 dat_out_hold        [TB_SLICES];

  // SNP out valid and not taken in the previous cycle
  bit                 snp_waiting         [TB_SLICES];
  int                 binv_busy_max       [TB_SLICES];

  function new(virtual mhn_port_if vif0, virtual mhn_port_if vif1);
    in_reset = 1'b1;
    cfg = new();
    cfg.read_plusargs();
    mhn_log::verbose = cfg.verbose;
    vifs[0]          = vif0;
    vifs[1]          = vif1;
    rule_check       = new();
    xbar             = new(cfg, rule_check);
    model            = new();
    sb               = new();
    sb.model         = model;

    for (int slice = 0; slice < TB_SLICES; slice++) begin
      mems[slice] = new(slice, cfg, vifs[slice]);
      apbs[slice] = new(slice, vifs[slice]);
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      cores[core]    = new(core, cfg, xbar, sb);
      sb.cores[core] = cores[core];
    end
    // The I/O requesters are built without drawing on this thread's random
    // state, so that runs without them keep the stimulus of their seed
    begin
      std::process self;
      string       state;
      self  = std::process::self();
      state = self.get_randstate();
      for (int index = 0; index < NUM_IO; index++)
      ios[index] = new(NUM_CORES + index, cfg, xbar, sb);
      self.set_randstate(state);
    end
    model.mems = mems;
  endfunction

  static function bit is_io_node(int node);
    return node >= NUM_CORES && node < NUM_REQ;
  endfunction

  // --------------------------------------------------------------------------
  // Address pools
  // --------------------------------------------------------------------------

  // A few sets, each with lines of both slices
  function void build_pool(int sets, int lines_per_set);
    pool.delete();
    pool_sets.delete();
    for (int set_index = 0; set_index < sets; set_index++) begin
      int set;
      set = $urandom_range(NUM_SETS - 1, 0);
      foreach (pool_sets[index]) if (pool_sets[index] == set) set = (set + 1) % NUM_SETS;
      pool_sets.push_back(set);
      for (int line_index = 0; line_index < lines_per_set; line_index++) begin
        bit [47:0] pa;
        pa = mhn_addr::make_pa(26'($urandom_range(32'h3ff_ffff, 0)), 11'(set), line_index % 2);
        pool.push_back(mhn_addr::line_of(pa));
      end
    end
    foreach (cores[core]) cores[core].pool = pool;
    foreach (ios[index]) ios[index].pool = pool;
  endfunction

  function void add_pool_line(line_addr_t line);
    int set;
    bit known;
    pool.push_back(line);
    set   = mhn_addr::set_of(line);
    known = 1'b0;
    foreach (pool_sets[index]) if (pool_sets[index] == set) known = 1'b1;
    if (!known) pool_sets.push_back(set);
  endfunction

  // --------------------------------------------------------------------------
  // Clock loop
  // --------------------------------------------------------------------------

  function void start();
    running = 1'b1;
    fork
      run_loop();
    join_none
  endfunction

  task run_loop();
    forever begin
      @(posedge vifs[0].clk);
      mhn_log::cycle++;
      if (!in_reset) begin
        sample ();
        deliver();
        foreach (cores[core]) cores[core].step();
        foreach (ios[index]) ios[index].step();
        watchdog();
      end else begin
        check_reset_outputs();
      end
      @(negedge vifs[0].clk);
      if (in_reset) drive_reset();
      else drive();
    end
  endtask

  function void progress();
    last_progress  = mhn_log::cycle;
    last_handshake = mhn_log::cycle;
  endfunction

  function void sample ();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      virtual mhn_port_if vif;
      vif = vifs[slice];

      if (mems[slice].sample_b()) progress();

      // Register writes that the stash checks follow
      if (vif.psel && vif.penable && vif.pready && vif.pwrite && !vif.pslverr) begin
        model.on_reg_write(slice, int'(vif.paddr), vif.pwdata, vif.pstrb);
      end

      // Stash order at the slice outputs, Comp before offer in one cycle
      if (vif.rsp_out_valid) rule_check.on_slice_rsp_out(slice, vif.rsp_out_flit);
      if (vif.snp_valid) begin
        rule_check.on_slice_snp(slice, vif.snp_flit, !snp_waiting[slice], vif.snp_ready);
      end
      snp_waiting[slice] = vif.snp_valid && !vif.snp_ready;

      // RSP in and DAT in are always open from the second cycle after reset
      if (mhn_log::cycle >= reset_release_cycle + 4 &&
          (vif.rsp_in_ready !== 1'b1 || vif.dat_in_ready !== 1'b1)) begin
        mhn_log::error($sformatf("slice %0d: RSP in or DAT in not ready", slice));
      end

      // Nothing leaves a slice before it has accepted a request
      if (!req_taken[slice] && (vif.snp_valid || vif.rsp_out_valid || vif.dat_out_valid ||
                                vif.arvalid || vif.awvalid || vif.wvalid)) begin
        mhn_log::error($sformatf("slice %0d: output valid before any request", slice));
        req_taken[slice] = 1'b1;
      end
      if (vif.req_valid && vif.req_ready) req_taken[slice] = 1'b1;

      if (vif.req_ready && !req_open_seen[slice]) begin
        req_open_seen[slice]  = 1'b1;
        req_open_cycle[slice] = mhn_log::cycle;
      end
      if (vif.req_valid && vif.req_ready) begin
        touched_sets[slice][mhn_addr::set_of(vif.req_flit.addr[47:6])] = 1'b1;
        model.on_req(slice, vif.req_flit);
        req_accepted[slice]++;
        last_req_cycle[slice] = mhn_log::cycle;
        last_req_line[slice]  = vif.req_flit.addr[47:6];
        req_busy[slice]       = 1'b0;
        progress();
      end
      if (vif.snp_valid && vif.snp_ready) begin
        model.on_snp(slice, vif.snp_flit);
        apply_settled();
        xbar.from_slice_snp(vif.snp_flit);
        if (vif.snp_flit.src_id != HOME_NODE_BASE + slice) begin
          mhn_log::error($sformatf("slice %0d: snoop SrcID %0d", slice, vif.snp_flit.src_id));
        end
        snoops_sent[slice]++;
        progress();
      end
      if (vif.rsp_out_valid && vif.rsp_out_ready) begin
        model.on_rsp_out(slice, vif.rsp_out_flit);
        apply_settled();
        if (is_io_node(vif.rsp_out_flit.tgt_id) && vif.rsp_out_flit.opcode == RSP_COMP) begin
          io_write_done(vif.rsp_out_flit);
        end
        if (vif.rsp_out_flit.opcode == RSP_COMP && vif.rsp_out_flit.tgt_id < NUM_REQ) begin
          atomic_final(vif.rsp_out_flit.tgt_id, vif.rsp_out_flit.txn_id, vif.rsp_out_flit.err);
        end
        xbar.from_slice_rsp(vif.rsp_out_flit);
        if (vif.rsp_out_flit.opcode == RSP_RETRY_ACK) retry_acks[slice]++;
        if (vif.rsp_out_flit.opcode == RSP_CREDIT_GRANT) credit_grants[slice]++;
        if (vif.rsp_out_flit.src_id != HOME_NODE_BASE + slice) begin
          mhn_log::error($sformatf("slice %0d: RSP SrcID %0d", slice, vif.rsp_out_flit.src_id));
        end
        progress();
      end
      if (vif.dat_out_valid && vif.dat_out_ready) begin
        rule_check.on_slice_dat_out(slice, vif.dat_out_flit);
        model.on_dat_out(slice, vif.dat_out_flit);
        apply_settled();
        if (vif.dat_out_flit.tgt_id < NUM_REQ && mhn_xbar::is_home(vif.dat_out_flit.src_id)) begin
          atomic_final(vif.dat_out_flit.tgt_id, vif.dat_out_flit.txn_id, vif.dat_out_flit.err);
        end
        xbar.from_slice_dat(vif.dat_out_flit);
        progress();
      end
      if (vif.rsp_in_valid && vif.rsp_in_ready) begin
        rule_check.on_slice_rsp_in(slice, vif.rsp_in_flit);
        model.on_rsp_in(slice, vif.rsp_in_flit);
        rsp_busy[slice] = 1'b0;
        progress();
      end
      if (vif.dat_in_valid && vif.dat_in_ready) begin
        model.on_dat_in(slice, vif.dat_in_flit);
        dat_busy[slice] = 1'b0;
        progress();
      end
      if (vif.arvalid && !arvalid_before[slice]) first_arvalid_cycle[slice] = mhn_log::cycle;
      arvalid_before[slice] = vif.arvalid;
      if (mems[slice].sample()) progress();
      if (vif.irq_err) irq_seen[slice]++;
      if (binv_monitor) begin
        int busy;
        busy = dir_access.binv_busy_count(slice);
        if (busy > binv_busy_max[slice]) binv_busy_max[slice] = busy;
      end
    end
  endfunction

  // The Comp of an I/O write at the home port makes its data the line's value
  function void io_write_done(rsp_flit_t flit);
    io_write_final(flit.tgt_id, flit.txn_id, flit.err);
  endfunction

  function void io_write_final(int node, int txn, resp_err_e err);
    mhn_io     requester;
    mhn_io_req request;
    requester = ios[node-NUM_CORES];
    if (!requester.by_txn.exists(txn)) return;
    request = requester.by_txn[txn];
    if (request.raw || !request.data_sent || request.final_seen) return;
    if (!mhn_io::is_write(request.opcode)) return;
    request.final_seen = 1'b1;
    if (err == ERR_OK) begin
      sb.on_io_write(requester.id, request.line, request.wr_data, request.wr_be);
    end else begin
      // A failed write may have dropped dirty data taken from a core
      sb.lost_lines[request.line] = 1'b1;
    end
  endfunction

  // An I/O write or atomic whose final response still waits in the slice
  // when the next request of its line shows a response has taken effect, so
  // its data is applied then, with the error that the model expects
  function void apply_settled();
    while (model.settled_finals.size() != 0) begin
      mhn_model_req request;
      request = model.settled_finals.pop_front();
      if (is_io_node(request.source) && mhn_model::is_io_write(request.opcode)) begin
        io_write_final(request.source, request.txn, request.comp_err);
      end else begin
        atomic_final(request.source, request.txn, request.comp_err);
      end
    end
  endfunction

  function void core_atomic_final(int node, int txn, resp_err_e err);
    mhn_core_req request;
    if (!cores[node].by_txn.exists(txn)) return;
    request = cores[node].by_txn[txn];
    if (!request.atomic || request.dbid < 0) return;
    cores[node].home_final(request, err);
  endfunction

  // The final response of an atomic at the home port fixes its old value
  function void atomic_final(int node, int txn, resp_err_e err);
    mhn_io     requester;
    mhn_io_req request;
    if (node < NUM_CORES) begin
      core_atomic_final(node, txn, err);
      return;
    end
    requester = ios[node-NUM_CORES];
    if (!requester.by_txn.exists(txn)) return;
    request = requester.by_txn[txn];
    if (!request.atomic || request.raw || request.dbid < 0) return;
    requester.home_final(request, err);
  endfunction

  // Flits whose mesh delay has passed reach their requesters
  function void deliver();
    snp_packet_t snoops[$];
    rsp_packet_t responses[$];
    dat_packet_t data[$];
    snp_packet_t snp_kept[$];
    rsp_packet_t rsp_kept[$];
    dat_packet_t dat_kept[$];

    foreach (xbar.to_core_snp[index]) begin
      if (xbar.to_core_snp[index].due <= mhn_log::cycle) snoops.push_back(xbar.to_core_snp[index]);
      else snp_kept.push_back(xbar.to_core_snp[index]);
    end
    foreach (xbar.to_core_rsp[index]) begin
      if (xbar.to_core_rsp[index].due <= mhn_log::cycle)
        responses.push_back(xbar.to_core_rsp[index]);
      else rsp_kept.push_back(xbar.to_core_rsp[index]);
    end
    foreach (xbar.to_core_dat[index]) begin
      if (xbar.to_core_dat[index].due <= mhn_log::cycle) data.push_back(xbar.to_core_dat[index]);
      else dat_kept.push_back(xbar.to_core_dat[index]);
    end
    xbar.to_core_snp = snp_kept;
    xbar.to_core_rsp = rsp_kept;
    xbar.to_core_dat = dat_kept;

    foreach (snoops[index]) begin
      if (snoops[index].flit.tgt_id >= NUM_CORES) continue;
      rule_check.on_snp_delivered(snoops[index].flit);
      cores[snoops[index].flit.tgt_id].on_snp(snoops[index].flit);
    end
    foreach (responses[index]) begin
      if (is_io_node(responses[index].flit.tgt_id)) begin
        rule_check.on_rsp_delivered(responses[index].flit);
        ios[responses[index].flit.tgt_id-NUM_CORES].on_rsp(responses[index].flit);
        continue;
      end
      if (responses[index].flit.tgt_id >= NUM_CORES) continue;
      rule_check.on_rsp_delivered(responses[index].flit);
      cores[responses[index].flit.tgt_id].on_rsp(responses[index].flit);
    end
    foreach (data[index]) begin
      if (is_io_node(data[index].flit.tgt_id)) begin
        rule_check.on_dat_delivered(data[index].flit);
        ios[data[index].flit.tgt_id-NUM_CORES].on_dat(data[index].flit);
        continue;
      end
      if (data[index].flit.tgt_id >= NUM_CORES) continue;
      rule_check.on_dat_delivered(data[index].flit);
      cores[data[index].flit.tgt_id].on_dat(data[index].flit);
    end
  endfunction

  function void drive();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      virtual mhn_port_if vif;
      int                 index;
      vif = vifs[slice];

      if (!req_busy[slice] && !cfg.chance(cfg.input_gap_pct) && xbar.peek_req(slice, index)) begin
        req_now[slice]  = xbar.to_slice_req[slice][index].flit;
        req_busy[slice] = 1'b1;
        xbar.to_slice_req[slice].delete(index);
      end
      if (!rsp_busy[slice] && !cfg.chance(cfg.input_gap_pct) && xbar.peek_rsp(slice, index)) begin
        rsp_now[slice]  = xbar.to_slice_rsp[slice][index].flit;
        rsp_busy[slice] = 1'b1;
        xbar.to_slice_rsp[slice].delete(index);
      end
      if (!dat_busy[slice] && !cfg.chance(cfg.input_gap_pct) && xbar.peek_dat(slice, index)) begin
        dat_now[slice]  = xbar.to_slice_dat[slice][index].flit;
        dat_busy[slice] = 1'b1;
        xbar.to_slice_dat[slice].delete(index);
      end
      vif.req_valid     = req_busy[slice];
      vif.req_flit      = req_busy[slice] ? req_now[slice] : '0;
      vif.rsp_in_valid  = rsp_busy[slice];
      vif.rsp_in_flit   = rsp_busy[slice] ? rsp_now[slice] : '0;
      vif.dat_in_valid  = dat_busy[slice];
      vif.dat_in_flit   = dat_busy[slice] ? dat_now[slice] : '0;
      vif.snp_ready     = !cfg.chance(cfg.output_stall_pct);
      vif.rsp_out_ready = !cfg.chance(cfg.output_stall_pct);
      vif.dat_out_ready = !dat_out_hold[slice] && !cfg.chance(cfg.output_stall_pct);
      mems[slice].drive();
    end
  endfunction

  function void drive_reset();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      virtual mhn_port_if vif;
      vif               = vifs[slice];
      vif.req_valid     = 1'b0;
      vif.req_flit      = '0;
      vif.rsp_in_valid  = 1'b0;
      vif.rsp_in_flit   = '0;
      vif.dat_in_valid  = 1'b0;
      vif.dat_in_flit   = '0;
      vif.snp_ready     = 1'b0;
      vif.rsp_out_ready = 1'b0;
      vif.dat_out_ready = 1'b0;
      mems[slice].drive_reset();
    end
  endfunction

  // While reset is asserted every ready and valid output is low
  function void check_reset_outputs();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      virtual mhn_port_if vif;
      vif = vifs[slice];
      if (vif.rst_n) continue;
      if (vif.req_ready !== 1'b0 || vif.snp_valid !== 1'b0 || vif.rsp_in_ready !== 1'b0 ||
          vif.rsp_out_valid !== 1'b0 || vif.dat_in_ready !== 1'b0 ||
          vif.dat_out_valid !== 1'b0 || vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 ||
          vif.bready !== 1'b0 || vif.arvalid !== 1'b0 || vif.rready !== 1'b0 ||
          vif.pready !== 1'b0 || vif.irq_err !== 1'b0) begin
        mhn_log::error($sformatf("slice %0d: a valid or ready output is not low in reset", slice));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------

  function bit traffic_pending();
    foreach (cores[core]) if (cores[core].outstanding() != 0) return 1'b1;
    foreach (ios[index]) if (ios[index].outstanding() != 0) return 1'b1;
    if (xbar.pending() != 0) return 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      if (req_busy[slice] || rsp_busy[slice] || dat_busy[slice] || mems[slice].busy()) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void watchdog();
    if (!traffic_pending()) begin
      last_progress = mhn_log::cycle;
      return;
    end
    if (mhn_log::cycle - last_progress > cfg.watchdog_cycles) begin
      report_stuck();
      mhn_log::fatal(
          $sformatf("watchdog: no transfer at any slice port for %0d cycles", cfg.watchdog_cycles));
    end
    if (mhn_log::cycle % 1024 == 0) begin
      foreach (cores[core]) begin
        foreach (cores[core].by_txn[txn]) begin
          int unsigned age;
          age = mhn_log::cycle - cores[core].by_txn[txn].issue_cycle;
          if (age > max_request_age) max_request_age = age;
          if (age > cfg.request_age_limit) begin
            report_stuck();
            mhn_log::fatal($sformatf(
                           "watchdog: core %0d %s txn %0d on %s open for %0d cycles",
                           core,
                           cores[core].by_txn[txn].opcode.name(),
                           txn,
                           mhn_addr::str(
                               cores[core].by_txn[txn].line
                           ),
                           age
                           ));
          end
        end
      end
      foreach (ios[index]) begin
        foreach (ios[index].by_txn[txn]) begin
          int unsigned age;
          age = mhn_log::cycle - ios[index].by_txn[txn].issue_cycle;
          if (age > max_request_age) max_request_age = age;
          if (age > cfg.request_age_limit) begin
            report_stuck();
            mhn_log::fatal($sformatf(
                           "watchdog: io %0d %s txn %0d on %s open for %0d cycles",
                           ios[index].id,
                           ios[index].by_txn[txn].opcode.name(),
                           txn,
                           mhn_addr::str(
                               ios[index].by_txn[txn].line
                           ),
                           age
                           ));
          end
        end
      end
    end
  endfunction

  function void report_stuck();
    int shown;
    shown = 0;
    foreach (cores[core]) begin
      foreach (cores[core].by_txn[txn]) begin
        mhn_core_req request;
        request = cores[core].by_txn[txn];
        if (shown < 12) begin
          mhn_log::info($sformatf(
                        "open: core %0d %s txn %0d %s since %0d%s",
                        core,
                        request.opcode.name(),
                        txn,
                        mhn_addr::str(
                            request.line
                        ),
                        request.issue_cycle,
                        request.retried ? " retried" : ""
                        ));
        end
        shown++;
      end
    end
    foreach (ios[index]) begin
      foreach (ios[index].by_txn[txn]) begin
        mhn_io_req request;
        request = ios[index].by_txn[txn];
        if (shown < 12) begin
          mhn_log::info($sformatf(
                        "open: io %0d %s txn %0d %s since %0d%s%s",
                        ios[index].id,
                        request.opcode.name(),
                        txn,
                        mhn_addr::str(
                            request.line
                        ),
                        request.issue_cycle,
                        request.retried ? " retried" : "",
                        request.dbid >= 0 ? " data sent" : ""
                        ));
        end
        shown++;
      end
    end
    mhn_log::info($sformatf("open requests %0d, mesh flits %0d", shown, xbar.pending()));
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      mhn_log::info($sformatf(
                    "slice %0d: REQ %0b RSP %0b DAT %0b held, memory reads %0d writes %0d beats %0d B %0d",
                    slice,
                    req_busy[slice],
                    rsp_busy[slice],
                    dat_busy[slice],
                    mems[slice].reads.size(),
                    mems[slice].writes.size(),
                    mems[slice].beats.size(),
                    mems[slice].bresps.size()
                    ));
    end
    foreach (cores[core]) begin
      if (!cores[core].idle()) begin
        mhn_log::info($sformatf(
                      "core %0d: directed %0d, random left %0d",
                      core,
                      cores[core].directed.size(),
                      cores[core].requests_left
                      ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Test services
  // --------------------------------------------------------------------------

  task wait_cycles(int count);
    repeat (count) @(posedge vifs[0].clk);
  endtask

  function bit quiet();
    foreach (cores[core]) if (!cores[core].idle()) return 1'b0;
    foreach (ios[index]) if (!ios[index].idle()) return 1'b0;
    return !traffic_pending();
  endfunction

  // Waits until nothing is open and the ports have been still for a while
  task wait_quiet(int settle = 64);
    int unsigned start;
    start = mhn_log::cycle;
    forever begin
      @(posedge vifs[0].clk);
      if (quiet() && mhn_log::cycle - last_handshake >= settle) break;
      if (mhn_log::cycle - start > cfg.quiesce_limit) begin
        report_stuck();
        mhn_log::fatal($sformatf("traffic did not drain in %0d cycles", cfg.quiesce_limit));
      end
    end

    // Every stash has completed, so one with no offer seen sent none
    model.settle_stashes();
  endtask

  task wait_done(mhn_core_req request, int limit = 20000);
    int unsigned start;
    start = mhn_log::cycle;
    while (!request.done) begin
      @(posedge vifs[0].clk);
      if (mhn_log::cycle - start > limit) begin
        report_stuck();
        mhn_log::fatal($sformatf(
                       "%s on %s not done in %0d cycles",
                       request.opcode.name(),
                       mhn_addr::str(
                           request.line
                       ),
                       limit
                       ));
      end
    end
  endtask

  task wait_io_done(mhn_io_req request, int limit = 20000);
    int unsigned start;
    start = mhn_log::cycle;
    while (!request.done) begin
      @(posedge vifs[0].clk);
      if (mhn_log::cycle - start > limit) begin
        report_stuck();
        mhn_log::fatal($sformatf(
                       "%s on %s not done in %0d cycles",
                       request.opcode.name(),
                       mhn_addr::str(
                           request.line
                       ),
                       limit
                       ));
      end
    end
  endtask

  // Issue one request and wait for it
  task do_request(int core, req_op_e opcode, line_addr_t line, output mhn_core_req request);
    request = cores[core].queue_request(opcode, line);
    wait_done(request);
  endtask

  task wait_scrub();
    int unsigned start;
    start = mhn_log::cycle;
    while (!(req_open_seen[0] && req_open_seen[1])) begin
      @(posedge vifs[0].clk);
      if (mhn_log::cycle - start > 20000) mhn_log::fatal("REQ did not open after reset");
    end
  endtask

  task reset(int cycles = 8);
    @(negedge vifs[0].clk);
    in_reset = 1'b1;
    for (int slice = 0; slice < TB_SLICES; slice++) vifs[slice].rst_n = 1'b0;
    clear();
    repeat (cycles) @(negedge vifs[0].clk);
    for (int slice = 0; slice < TB_SLICES; slice++) vifs[slice].rst_n = 1'b1;
    in_reset            = 1'b0;
    reset_release_cycle = mhn_log::cycle;
    last_progress       = mhn_log::cycle;

    // +stash_en sets CTRL.STASH_EN with VIC_EN at both slices, once PREADY
    // can rise
    if (cfg.stash_enable) begin
      repeat (4) @(negedge vifs[0].clk);
      for (int slice = 0; slice < TB_SLICES; slice++) apbs[slice].write(12'h008, 32'h5);
    end
  endtask

  function void clear();
    xbar.clear();
    rule_check.clear();
    model.clear();
    sb.clear();
    foreach (cores[core]) cores[core].clear();
    foreach (ios[index]) ios[index].clear();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      mems[slice].clear();
      apbs[slice].idle();
      req_busy[slice]      = 1'b0;
      rsp_busy[slice]      = 1'b0;
      dat_busy[slice]      = 1'b0;
      req_open_seen[slice] = 1'b0;
      req_taken[slice]     = 1'b0;
      snp_waiting[slice]   = 1'b0;
    end
    drive_reset();
  endfunction

  // The I/O requesters send io_share_pct percent of the requests, at a rate
  // that lets them finish with the cores
  function void start_random(int requests);
    int share;
    foreach (cores[core]) begin
      cores[core].random_on     = core < cfg.cores_active;
      cores[core].requests_left = core < cfg.cores_active ? requests : 0;
    end
    share = cfg.io_share_pct < 0 ? 0 : (cfg.io_share_pct > 90 ? 90 : cfg.io_share_pct);
    foreach (ios[index]) begin
      ios[index].random_on = share > 0;
      ios[index].requests_left = requests * cfg.cores_active * share / (NUM_IO * (100 - share));
      ios[index].issue_per_10k = cfg.issue_pct * 100 * cfg.cores_active * share /
          (NUM_IO * (100 - share));
      if (ios[index].issue_per_10k > 10000) ios[index].issue_per_10k = 10000;
    end
  endfunction

  // Quiescent checks of caches, memory and both directories, over every set
  // that a request reached since the start, resets included
  task check_quiet();
    model.settle_stashes();
    pool_sets = pool_sets.unique();
    sb.check_values(mems);
    if (cfg.check_directory) begin
      for (int slice = 0; slice < TB_SLICES; slice++) begin
        int sets   [$];
        bit touched[int];
        foreach (pool_sets[index]) touched_sets[slice][pool_sets[index]] = 1'b1;
        touched = touched_sets[slice];
        foreach (touched[set]) sets.push_back(set);
        sb.check_directory(slice, sets);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stashing
  // --------------------------------------------------------------------------

  // Offers and answers as the cores saw them, by slice
  function void report_stash();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      int offers;
      int accepts;
      int declines;
      offers   = 0;
      accepts  = 0;
      declines = 0;
      foreach (cores[core]) begin
        offers += cores[core].slice_offers[slice];
        accepts += cores[core].slice_accepts[slice];
        declines += cores[core].slice_declines[slice];
      end
      $display("[stash] slice %0d offers %0d accepts %0d declines %0d", slice, offers, accepts,
               declines);
    end
  endfunction

  // The same at the slice ports, with the answers that counted as declines
  // and the stashes that sent no offer
  function void report_stash_ports();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      mhn_log::info($sformatf(
                    "slice %0d stash ports: offers %0d accepts %0d declines %0d (error answers %0d) unsent %0d",
                    slice, model.stash_offers[slice], model.stash_accepts[slice],
                    model.stash_declines[slice], model.stash_error_answers[slice],
                    model.stash_unsent[slice]));
    end
    mhn_log::info($sformatf("stash fills checked %0d, answers checked %0d", sb.stash_reads_checked,
                            rule_check.stash_answers));
    foreach (model.flow_seen[combination]) begin
      if (combination.substr(0, 4) == "STASH" || combination.substr(0, 8) == "REQ_STASH" ||
          combination.substr(0, 26) == "REQ_WRITE_UNIQUE_FULL_STASH" ||
          combination.substr(0, 25) == "REQ_WRITE_UNIQUE_PTL_STASH") begin
        mhn_log::info($sformatf("stash flow %s x%0d", combination, model.flow_seen[combination]));
      end
    end
  endfunction

  // Takes a core offline as section 11.1 and rule 15 give: it declines every
  // offer from here on, finishes its open work and accepted stashes, writes
  // back dirty lines, drops clean ones, and only then is marked offline at
  // both slices. The purge is left to the caller.
  task take_offline(int core, int limit = 20000);
    mhn_core     target;
    line_addr_t  held        [         $];
    int unsigned start;
    bit          core_running[NUM_CORES];
    bit          io_running  [   NUM_IO];
    target = cores[core];
    target.stash_quiesce();
    target.random_on = 1'b0;
    start            = mhn_log::cycle;
    while (target.outstanding() != 0 || target.directed.size() != 0) begin
      @(posedge vifs[0].clk);
      if (mhn_log::cycle - start > limit) begin
        report_stuck();
        mhn_log::fatal($sformatf("core %0d did not drain in %0d cycles before going offline", core,
                                 limit));
      end
    end
    foreach (target.lines[line]) held.push_back(line);
    foreach (held[index]) begin
      if (!target.lines.exists(held[index])) continue;
      if (target.lines[held[index]].state == CS_M) begin
        mhn_core_req handle;
        handle = target.queue_request(REQ_WRITE_BACK_FULL, held[index]);
        wait_done(handle, limit);
      end else begin
        target.silent_drop(held[index]);
      end
    end
    target.go_offline();
    rule_check.offline[core] = 1'b1;

    // Random traffic pauses while the bit is written, because the model
    // cannot tell which snoops in flight saw it
    foreach (cores[index]) begin
      core_running[index]    = cores[index].random_on;
      cores[index].random_on = 1'b0;
    end
    foreach (ios[index]) begin
      io_running[index]    = ios[index].random_on;
      ios[index].random_on = 1'b0;
    end
    wait_quiet();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      bit [11:0] addr;
      bit [31:0] mask;
      addr = core < 32 ? 12'h018 : 12'h01c;
      apbs[slice].read(addr, mask);
      apbs[slice].write(addr, mask | (32'h1 << (core % 32)));
      model.set_offline(slice, core, 1'b1);
    end
    foreach (cores[index]) cores[index].random_on = core_running[index] && index != core;
    foreach (ios[index]) ios[index].random_on = io_running[index];
  endtask

  function void io_final_check();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      for (int trk = 0; trk < SNP_TXN_BINV_BASE; trk++) begin
        if (model.snoops_open[slice][trk] != 0) begin
          mhn_log::error($sformatf(
                         "slice %0d tracker %0d ends with %0d snoops unanswered at the slice",
                         slice,
                         trk,
                         model.snoops_open[slice][trk]
                         ));
        end
      end
    end
  endfunction

  task finish(string summary);
    wait_quiet();
    check_quiet();
    model.final_check();
    rule_check.final_check();
    io_final_check();
    if (cfg.stash_pct > 0 || cfg.stash_enable) begin
      report_stash();
      report_stash_ports();
    end
    mhn_log::info($sformatf(
                  "summary: %s | requests %0d/%0d retries %0d/%0d snoops %0d/%0d reads checked %0d (ReadOnce %0d) I/O writes %0d atomics %0d final responses overtaken %0d directory lines compared %0d errors %0d",
                  summary,
                  req_accepted[0],
                  req_accepted[1],
                  retry_acks[0],
                  retry_acks[1],
                  snoops_sent[0],
                  snoops_sent[1],
                  sb.reads_checked,
                  sb.once_checked,
                  model.io_writes_checked,
                  model.atomics_checked,
                  model.finals_overtaken,
                  sb.lines_compared,
                  mhn_log::errors
                  ));
    if (mhn_log::errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", mhn_log::errors);
    $finish;
  endtask

endclass
