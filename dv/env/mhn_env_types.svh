// ============================================================================
// mhn_env_types.svh  Testbench constants, address map and settings
// ============================================================================

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

localparam int TB_SLICES = 2;
localparam int HOME_NODE_BASE = 96;
localparam int LINE_BYTES = 64;

typedef bit [41:0] line_addr_t;
typedef bit [511:0] line_data_t;

// Field-check kinds as the registers log them
localparam int FIELD_OPCODE = 0;
localparam int FIELD_CLASS = 1;
localparam int FIELD_SOURCE = 2;
localparam int FIELD_ADDRESS = 3;
localparam int FIELD_ATOMIC = 4;
localparam int FIELD_CREDIT = 5;
localparam int FIELD_OFFLINE = 6;

typedef enum int {
  CS_I,
  CS_S,
  CS_E,
  CS_M
} cache_state_e;

// How a core answers a stash offer that rule 12 lets it accept
typedef enum int {
  STASH_BY_RATE,
  STASH_ACCEPT,
  STASH_DECLINE
} stash_policy_e;

function automatic bit is_stash_op(req_op_e opcode);
  return op_is_stash_write(opcode) || op_is_stash_once(opcode);
endfunction

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------

// Line address is PA[47:6], and the set index is the low SET_W bits of
// PA[47:11]. The slice index is PA[10:6] XOR the 5-bit groups of PA[47:11],
// the last group zero-extended. make_pa places the set at PA[21:11], which is
// also the set of the reduced builds while the set number fits their index.
class mhn_addr;

  static function int fold_upper(bit [47:0] pa);
    bit [39:0] upper;
    int        fold;
    upper = 40'(pa[47:11]);
    fold  = 0;
    for (int group = 0; group < 8; group++) begin
      fold = fold ^ int'(upper[group*5+:5]);
    end
    return fold;
  endfunction

  static function int slice_of(bit [47:0] pa);
    return int'(pa[10:6]) ^ fold_upper(pa);
  endfunction

  static function int slice_of_line(line_addr_t line);
    return slice_of({line, 6'h0});
  endfunction

  static function int home_of_line(line_addr_t line);
    return HOME_NODE_BASE + slice_of_line(line);
  endfunction

  static function bit [47:0] make_pa(bit [25:0] tag, bit [10:0] set, int slice);
    bit [47:0] pa;
    pa        = '0;
    pa[47:22] = tag;
    pa[21:11] = set;
    pa[10:6]  = 5'(slice ^ fold_upper(pa));
    return pa;
  endfunction

  static function line_addr_t line_of(bit [47:0] pa);
    return pa[47:6];
  endfunction

  static function bit [47:0] pa_of(line_addr_t line);
    return {line, 6'h0};
  endfunction

  static function int set_of(line_addr_t line);
    return int'(line[5+:SET_W]);
  endfunction

  static function bit [25:0] tag_of(line_addr_t line);
    return line[41:16];
  endfunction

  // Nearest line address to pa that the given slice owns
  static function bit [47:0] nearest_in_slice(bit [47:0] pa, int slice);
    bit [47:0] probe;
    for (int step = 0; step < 4096; step++) begin
      probe = (pa & ~48'h3f) + 48'(step * LINE_BYTES);
      if (slice_of(probe) == slice) return probe;
      probe = (pa & ~48'h3f) - 48'(step * LINE_BYTES);
      if (slice_of(probe) == slice) return probe;
    end
    return '0;
  endfunction

  static function string str(line_addr_t line);
    return $sformatf("0x%012h", pa_of(line));
  endfunction

endclass

// Memory content of a line never written since reset
function automatic line_data_t initial_line_value(line_addr_t line);
  line_data_t value;
  for (int word = 0; word < 16; word++) begin
    value[word*32+:32] = 32'(line) ^ (32'h9e37_79b9 * (word + 1)) ^ 32'(line >> 32);
  end
  return value;
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------

class mhn_cfg;

  // Mesh
  int mesh_latency_min   = 2;
  int mesh_latency_max   = 12;
  int input_gap_pct      = 20;
  int output_stall_pct   = 20;

  // Memory
  int mem_latency_min    = 20;
  int mem_latency_max    = 60;
  int axi_stall_pct      = 20;
  int bresp_latency_min  = 1;
  int bresp_latency_max  = 8;
  int r_interleave_pct   = 50;

  // Requesters
  int cores_active       = 64;
  int cache_lines        = 4;
  int max_outstanding    = 4;
  int issue_pct          = 5;
  int store_pct          = 30;
  int pool_sets          = 4;
  int pool_lines_per_set = 6;
  int wb_pct             = 20;
  int silent_drop_pct    = 5;

  // I/O requesters: percent of the random requests that they send
  int io_share_pct       = 0;
  int io_outstanding     = 4;
  int atomic_pct         = 0;

  // Stashing: share of the random requests, and accept rate of the targets
  int stash_pct          = 0;
  int stash_accept_pct   = 100;
  bit stash_enable       = 1'b0;

  // Open-loop traffic on uniformly random lines
  bit open_loop          = 1'b0;
  int issue_per_10k      = 147;
  int issue_period       = 0;
  bit balance_slices     = 1'b0;

  // Run
  int requests_per_core  = 40;
  int watchdog_cycles    = 20000;
  int request_age_limit  = 60000;
  int quiesce_limit      = 200000;
  bit check_directory    = 1'b1;
  int verbose            = 0;

  function void read_plusargs();
    void'($value$plusargs("mesh_lat_min=%d", mesh_latency_min));
    void'($value$plusargs("mesh_lat_max=%d", mesh_latency_max));
    void'($value$plusargs("input_gap=%d", input_gap_pct));
    void'($value$plusargs("output_stall=%d", output_stall_pct));
    void'($value$plusargs("mem_lat_min=%d", mem_latency_min));
    void'($value$plusargs("mem_lat_max=%d", mem_latency_max));
    void'($value$plusargs("axi_stall=%d", axi_stall_pct));
    void'($value$plusargs("cores=%d", cores_active));
    void'($value$plusargs("cache_lines=%d", cache_lines));
    void'($value$plusargs("outstanding=%d", max_outstanding));
    void'($value$plusargs("issue=%d", issue_pct));
    void'($value$plusargs("pool_sets=%d", pool_sets));
    void'($value$plusargs("pool_lines=%d", pool_lines_per_set));
    void'($value$plusargs("requests=%d", requests_per_core));
    void'($value$plusargs("silent_drop=%d", silent_drop_pct));
    void'($value$plusargs("io_share=%d", io_share_pct));
    void'($value$plusargs("io_outstanding=%d", io_outstanding));
    void'($value$plusargs("atomic_pct=%d", atomic_pct));
    void'($value$plusargs("stash_pct=%d", stash_pct));
    void'($value$plusargs("stash_accept=%d", stash_accept_pct));
    if ($test$plusargs("stash_en")) stash_enable = 1'b1;
    void'($value$plusargs("issue10k=%d", issue_per_10k));
    if ($test$plusargs("balance")) balance_slices = 1'b1;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("verbose=%d", verbose));
  endfunction

  function int mesh_delay();
    return $urandom_range(mesh_latency_max, mesh_latency_min);
  endfunction

  function int mem_delay();
    return $urandom_range(mem_latency_max, mem_latency_min);
  endfunction

  function bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

endclass
