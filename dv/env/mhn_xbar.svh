// ============================================================================
// mhn_xbar.svh  Testbench mesh with per-flit random latency
// ============================================================================

typedef struct {
  int unsigned due;
  req_flit_t   flit;
} req_packet_t;

typedef struct {
  int unsigned due;
  snp_flit_t   flit;
} snp_packet_t;

typedef struct {
  int unsigned due;
  rsp_flit_t   flit;
} rsp_packet_t;

typedef struct {
  int unsigned due;
  dat_flit_t   flit;
} dat_packet_t;

// Extra delay for chosen flits, used by directed tests
typedef struct {
  bit is_dat;
  int source;
  int target;
  int opcode;
  int extra;
  int remaining;
} delay_rule_t;

class mhn_xbar;

  mhn_cfg       cfg;
  mhn_req_check rule_check;

  // Toward the slices
  req_packet_t  to_slice_req [TB_SLICES] [$];
  rsp_packet_t  to_slice_rsp [TB_SLICES] [$];
  dat_packet_t  to_slice_dat [TB_SLICES] [$];

  // Toward the requesters
  snp_packet_t  to_core_snp  [        $];
  rsp_packet_t  to_core_rsp  [        $];
  dat_packet_t  to_core_dat  [        $];

  delay_rule_t  rules        [        $];
  int unsigned  flits_routed;

  function new(mhn_cfg cfg, mhn_req_check rule_check);
    this.cfg        = cfg;
    this.rule_check = rule_check;
  endfunction

  function void clear();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      to_slice_req[slice].delete();
      to_slice_rsp[slice].delete();
      to_slice_dat[slice].delete();
    end
    to_core_snp.delete();
    to_core_rsp.delete();
    to_core_dat.delete();
    rules.delete();
  endfunction

  function int pending();
    int count;
    count = to_core_snp.size() + to_core_rsp.size() + to_core_dat.size();
    for (int slice = 0; slice < TB_SLICES; slice++) begin
      count += to_slice_req[slice].size() + to_slice_rsp[slice].size() + to_slice_dat[slice].size();
    end
    return count;
  endfunction

  function void add_rule(bit is_dat, int source, int target, int opcode, int extra, int count);
    delay_rule_t rule;
    rule.is_dat    = is_dat;
    rule.source    = source;
    rule.target    = target;
    rule.opcode    = opcode;
    rule.extra     = extra;
    rule.remaining = count;
    rules.push_back(rule);
  endfunction

  function int unsigned due_time(bit is_dat, int source, int target, int opcode);
    int unsigned due;
    due = mhn_log::cycle + cfg.mesh_delay();
    foreach (rules[index]) begin
      if (rules[index].remaining != 0 && rules[index].is_dat == is_dat &&
          (rules[index].source < 0 || rules[index].source == source) &&
          (rules[index].target < 0 || rules[index].target == target) &&
          (rules[index].opcode < 0 || rules[index].opcode == opcode)) begin
        due += rules[index].extra;
        if (rules[index].remaining > 0) rules[index].remaining--;
        break;
      end
    end
    return due;
  endfunction

  static function int slice_of_node(int node);
    return node - HOME_NODE_BASE;
  endfunction

  static function bit is_home(int node);
    return node >= HOME_NODE_BASE && node < HOME_NODE_BASE + TB_SLICES;
  endfunction

  // --------------------------------------------------------------------------
  // Sends from requesters
  // --------------------------------------------------------------------------

  function void send_req(req_flit_t flit);
    req_packet_t packet;
    rule_check.on_req_sent(flit);
    if (!is_home(flit.tgt_id)) begin
      mhn_log::error($sformatf(
                     "REQ from %0d to node %0d, which is not a home", flit.src_id, flit.tgt_id));
      return;
    end
    packet.due  = due_time(1'b0, flit.src_id, flit.tgt_id, -1);
    packet.flit = flit;
    to_slice_req[slice_of_node(flit.tgt_id)].push_back(packet);
  endfunction

  function void send_rsp(rsp_flit_t flit);
    rsp_packet_t packet;
    rule_check.on_rsp_sent(flit);
    packet.due  = due_time(1'b0, flit.src_id, flit.tgt_id, int'(flit.opcode));
    packet.flit = flit;
    if (is_home(flit.tgt_id)) to_slice_rsp[slice_of_node(flit.tgt_id)].push_back(packet);
    else to_core_rsp.push_back(packet);
  endfunction

  function void send_dat(dat_flit_t flit);
    dat_packet_t packet;
    rule_check.on_dat_sent(flit);
    packet.due  = due_time(1'b1, flit.src_id, flit.tgt_id, int'(flit.opcode));
    packet.flit = flit;
    if (is_home(flit.tgt_id)) to_slice_dat[slice_of_node(flit.tgt_id)].push_back(packet);
    else to_core_dat.push_back(packet);
  endfunction

  // Flits outside any transaction, past the requester checker
  function void inject_rsp(int slice, rsp_flit_t flit);
    rsp_packet_t packet;
    packet.due  = mhn_log::cycle;
    packet.flit = flit;
    to_slice_rsp[slice].push_back(packet);
  endfunction

  function void inject_dat(int slice, dat_flit_t flit);
    dat_packet_t packet;
    packet.due  = mhn_log::cycle;
    packet.flit = flit;
    to_slice_dat[slice].push_back(packet);
  endfunction

  // --------------------------------------------------------------------------
  // Flits leaving the slices
  // --------------------------------------------------------------------------

  function void from_slice_snp(snp_flit_t flit);
    snp_packet_t packet;
    packet.due  = due_time(1'b0, flit.src_id, flit.tgt_id, 16 + int'(flit.opcode));
    packet.flit = flit;
    to_core_snp.push_back(packet);
    flits_routed++;
  endfunction

  function void from_slice_rsp(rsp_flit_t flit);
    rsp_packet_t packet;
    packet.due  = due_time(1'b0, flit.src_id, flit.tgt_id, int'(flit.opcode));
    packet.flit = flit;
    to_core_rsp.push_back(packet);
    flits_routed++;
  endfunction

  function void from_slice_dat(dat_flit_t flit);
    dat_packet_t packet;
    packet.due  = due_time(1'b1, flit.src_id, flit.tgt_id, int'(flit.opcode));
    packet.flit = flit;
    to_core_dat.push_back(packet);
    flits_routed++;
  endfunction

  // --------------------------------------------------------------------------
  // Next flit for a slice input; the earliest due flit in send order
  // --------------------------------------------------------------------------

  function bit peek_req(int slice, output int index);
    for (int position = 0; position < to_slice_req[slice].size(); position++) begin
      if (to_slice_req[slice][position].due <= mhn_log::cycle) begin
        index = position;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit peek_rsp(int slice, output int index);
    for (int position = 0; position < to_slice_rsp[slice].size(); position++) begin
      if (to_slice_rsp[slice][position].due <= mhn_log::cycle) begin
        index = position;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit peek_dat(int slice, output int index);
    for (int position = 0; position < to_slice_dat[slice].size(); position++) begin
      if (to_slice_dat[slice][position].due <= mhn_log::cycle) begin
        index = position;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endclass
