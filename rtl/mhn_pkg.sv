// ============================================================================
// mhn_pkg.sv : Malkoha-HN shared types and parameters
// ============================================================================

package mhn_pkg;

  // ==========================================================================
  // Build configuration
  // ==========================================================================

`ifdef MHN_CFG_PNR
  localparam int NUM_SETS = 256;
  localparam int NUM_WAYS = 16;
  localparam int NUM_TRK = 16;
  localparam int NUM_VIC = 16;
  localparam int NUM_BINV = 8;
  localparam int NUM_ACK = 8;
  localparam int NUM_DIR_BANKS = 2;
`elsif MHN_CFG_PROOF
  localparam int NUM_SETS = 4;
  localparam int NUM_WAYS = 2;
  localparam int NUM_TRK = 4;
  localparam int NUM_VIC = 4;
  localparam int NUM_BINV = 2;
  localparam int NUM_ACK = 2;
  localparam int NUM_DIR_BANKS = 2;
`else
  localparam int NUM_SETS = 2048;
  localparam int NUM_WAYS = 16;
  localparam int NUM_TRK = 64;
  localparam int NUM_VIC = 64;
  localparam int NUM_BINV = 8;
  localparam int NUM_ACK = 16;
  localparam int NUM_DIR_BANKS = 8;
`endif

  localparam int SET_W = $clog2(NUM_SETS);
  localparam int WAY_W = (NUM_WAYS > 1) ? $clog2(NUM_WAYS) : 1;

  // Directory banks, selected by the low set bits
  localparam int DIR_BANK_W = $clog2(NUM_DIR_BANKS);
  localparam int DIR_BANK_ROWS = NUM_SETS / NUM_DIR_BANKS;
  localparam int TRK_W = $clog2(NUM_TRK);
  localparam int VIC_W = $clog2(NUM_VIC);
  localparam int BINV_W = $clog2(NUM_BINV);
  localparam int ACK_W = $clog2(NUM_ACK);

  // Way locks: the trackers first, then the CompAck entries
  localparam int NUM_LOCK = NUM_TRK + NUM_ACK;

  // A client keeps its line this many cycles after its main-array lock drops,
  // the latest first lost pulse of a row read while the lock was visible
  localparam int LOST_WATCH = 6;
  localparam int LOST_WATCH_W = $clog2(LOST_WATCH);

  // Trackers and back-invalidation slots share the snoop engine, the data
  // buffer and the write path; an agent index with the top bit set is a slot
  localparam int AGENT_W = ((TRK_W > BINV_W) ? TRK_W : BINV_W) + 1;
  localparam int NUM_DATBUF = 8;
  localparam int DATBUF_W = 3;
  localparam int NUM_WID = 16;
  localparam int NUM_RETIRE = 8;
  localparam int NUM_SNP_JOBS = 8;
  localparam int SNP_JOB_W = 3;

  // ==========================================================================
  // Nodes and identifiers
  // ==========================================================================

  localparam int NODE_W = 7;
  localparam int NUM_CORES = 64;
  localparam int NUM_IO = 8;
  localparam int NUM_REQ = NUM_CORES + NUM_IO;
  localparam int CORE_W = 6;
  localparam int REQ_IDX_W = 7;
  localparam int TXN_W = 8;
  localparam int DBID_W = 8;

  // Snoop TxnIDs at or above this value belong to back-invalidation slots
  localparam int SNP_TXN_BINV_BASE = 64;

  // DBIDs at or above this value name CompAck entries
  localparam int ACK_DBID_BASE = 128;

  typedef logic [NODE_W-1:0] node_id_t;
  typedef logic [TXN_W-1:0] txn_id_t;
  typedef logic [DBID_W-1:0] dbid_t;
  typedef logic [CORE_W-1:0] core_id_t;
  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [BINV_W-1:0] binv_idx_t;
  typedef logic [AGENT_W-1:0] agent_t;

  function automatic agent_t agent_of_trk(trk_idx_t trk);
    return agent_t'(trk);
  endfunction

  function automatic agent_t agent_of_binv(binv_idx_t slot);
    return {1'b1, (AGENT_W - 1)'(slot)};
  endfunction

  function automatic logic agent_is_binv(agent_t agent);
    return agent[AGENT_W-1];
  endfunction

  // Index extractors read only part of their argument by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_idx_t agent_trk(agent_t agent);
    return agent[TRK_W-1:0];
  endfunction

  function automatic binv_idx_t agent_binv(agent_t agent);
    return agent[BINV_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Snoop TxnID of an agent: the tracker index, or 64 plus the slot
  function automatic txn_id_t agent_snp_txn(agent_t agent);
    if (agent_is_binv(agent)) begin
      return txn_id_t'(SNP_TXN_BINV_BASE) + txn_id_t'(agent_binv(agent));
    end
    return txn_id_t'(agent_trk(agent));
  endfunction

  // Agent named by a snoop response or snoop data TxnID, and whether any is
  function automatic logic snp_txn_known(txn_id_t txn);
    return (txn < txn_id_t'(NUM_TRK)) ||
        ((txn >= txn_id_t'(SNP_TXN_BINV_BASE)) &&
         (txn < txn_id_t'(SNP_TXN_BINV_BASE + NUM_BINV)));
  endfunction

  function automatic agent_t snp_txn_agent(txn_id_t txn);
    if (txn >= txn_id_t'(SNP_TXN_BINV_BASE)) begin
      return agent_of_binv(binv_idx_t'(txn - txn_id_t'(SNP_TXN_BINV_BASE)));
    end
    return agent_of_trk(trk_idx_t'(txn));
  endfunction

  // CompAck entries and their DBIDs
  typedef logic [ACK_W-1:0] ack_idx_t;

  typedef enum logic [1:0] {
    ACK_FREE    = 2'h0,
    ACK_CLAIMED = 2'h1,
    ACK_HELD    = 2'h2,
    ACK_ACKED   = 2'h3
  } ack_status_e;

  function automatic dbid_t ack_dbid(ack_idx_t entry);
    return dbid_t'(ACK_DBID_BASE) + dbid_t'(entry);
  endfunction

  function automatic logic dbid_is_ack(dbid_t dbid);
    return (dbid >= dbid_t'(ACK_DBID_BASE)) && (dbid < dbid_t'(ACK_DBID_BASE + NUM_ACK));
  endfunction

  // Only the low bits name the entry once the range is known
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ack_idx_t dbid_ack_entry(dbid_t dbid);
    return dbid[ACK_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Addresses
  // ==========================================================================

  localparam int PA_W = 48;
  localparam int LINE_OFS_W = 6;
  localparam int SLICE_W = 5;
  // Stored line key is PA[47:11]; PA[10:6] is rebuilt from the slice index
  localparam int LINE_W = PA_W - LINE_OFS_W - SLICE_W;
  localparam int TAG_W = LINE_W - SET_W;
  localparam int LINE_PA_W = PA_W - LINE_OFS_W;

  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLICE_W-1:0] slice_idx_t;

  function automatic slice_idx_t line_fold(line_t line);
    logic [39:0] padded;
    slice_idx_t fold;
    padded = {{(40 - LINE_W) {1'b0}}, line};
    fold   = '0;
    for (int group = 0; group < 8; group++) begin
      fold = fold ^ padded[group*SLICE_W+:SLICE_W];
    end
    return fold;
  endfunction

  // Field extractors read only part of their argument by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slice_idx_t pa_slice(pa_t addr);
    return addr[LINE_OFS_W+:SLICE_W] ^ line_fold(addr[PA_W-1-:LINE_W]);
  endfunction

  function automatic line_t pa_line(pa_t addr);
    return addr[PA_W-1-:LINE_W];
  endfunction

  function automatic pa_t line_pa(line_t line, slice_idx_t slice);
    return {line, slice ^ line_fold(line), {LINE_OFS_W{1'b0}}};
  endfunction

  function automatic set_idx_t line_set(line_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LINE_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Opcodes
  // ==========================================================================

  typedef enum logic [4:0] {
    REQ_READ_SHARED             = 5'h01,
    REQ_READ_UNIQUE             = 5'h02,
    REQ_CLEAN_UNIQUE            = 5'h03,
    REQ_MAKE_UNIQUE             = 5'h04,
    REQ_EVICT                   = 5'h05,
    REQ_WRITE_BACK_FULL         = 5'h06,
    REQ_READ_ONCE               = 5'h07,
    REQ_WRITE_UNIQUE_FULL       = 5'h08,
    REQ_WRITE_UNIQUE_PTL        = 5'h09,
    REQ_ATOMIC_STORE            = 5'h0a,
    REQ_ATOMIC_LOAD             = 5'h0b,
    REQ_ATOMIC_SWAP             = 5'h0c,
    REQ_ATOMIC_COMPARE          = 5'h0d,
    REQ_WRITE_UNIQUE_FULL_STASH = 5'h10,
    REQ_WRITE_UNIQUE_PTL_STASH  = 5'h11,
    REQ_STASH_ONCE_UNIQUE       = 5'h12,
    REQ_STASH_ONCE_SHARED       = 5'h13
  } req_op_e;

  typedef enum logic [2:0] {
    SNP_NONE       = 3'h0,
    SNP_ONCE       = 3'h1,
    SNP_UNIQUE     = 3'h2,
    SNP_INVALIDATE = 3'h3,
    SNP_SHARED_FWD = 3'h4,
    SNP_UNIQUE_FWD = 3'h5,
    SNP_STASH      = 3'h6
  } snp_op_e;

  // Home to requester and requester to home share one encoding space
  typedef enum logic [3:0] {
    RSP_COMP           = 4'h1,
    RSP_COMP_DBID      = 4'h2,
    RSP_DBID           = 4'h3,
    RSP_RETRY_ACK      = 4'h4,
    RSP_CREDIT_GRANT   = 4'h5,
    RSP_COMP_ACK       = 4'h8,
    RSP_SNP_RESP       = 4'h9,
    RSP_SNP_RESP_FWDED = 4'ha,
    RSP_STASH_ACCEPT   = 4'hb,
    RSP_STASH_DECLINE  = 4'hc
  } rsp_op_e;

  typedef enum logic [2:0] {
    DAT_COMP_DATA             = 3'h1,
    DAT_SNP_RESP_DATA         = 3'h2,
    DAT_SNP_RESP_DATA_FWDED   = 3'h3,
    DAT_COPY_BACK_WR_DATA     = 3'h4,
    DAT_NON_COPY_BACK_WR_DATA = 3'h5
  } dat_op_e;

  // Cache state carried in Resp fields
  typedef enum logic [2:0] {
    ST_I  = 3'h0,
    ST_SC = 3'h1,
    ST_UC = 3'h2,
    ST_UD = 3'h3,
    ST_SD = 3'h4
  } cstate_e;

  typedef enum logic [1:0] {
    ERR_OK    = 2'h0,
    ERR_DERR  = 2'h2,
    ERR_NDERR = 2'h3
  } resp_err_e;

  typedef enum logic [2:0] {
    AMO_ADD  = 3'h0,
    AMO_CLR  = 3'h1,
    AMO_SET  = 3'h2,
    AMO_EOR  = 3'h3,
    AMO_SMAX = 3'h4,
    AMO_SMIN = 3'h5,
    AMO_UMAX = 3'h6,
    AMO_UMIN = 3'h7
  } amo_op_e;

  // ==========================================================================
  // Flits
  // ==========================================================================

  localparam int DATA_W = 256;
  localparam int BE_W = DATA_W / 8;

  typedef struct packed {
    node_id_t   tgt_id;
    node_id_t   src_id;
    txn_id_t    txn_id;
    req_op_e    opcode;
    pa_t        addr;
    logic [2:0] size;
    amo_op_e    amo_op;
    logic       credited;
  } req_flit_t;

  // Stash requests name their target core in the size and amo_op bits
  function automatic core_id_t req_stash_tgt(logic [2:0] size, amo_op_e amo_op);
    return {size, amo_op};
  endfunction

  typedef struct packed {
    node_id_t             tgt_id;
    node_id_t             src_id;
    txn_id_t              txn_id;
    snp_op_e              opcode;
    logic [LINE_PA_W-1:0] addr;
    node_id_t             fwd_nid;
    txn_id_t              fwd_txn_id;
  } snp_flit_t;

  typedef struct packed {
    node_id_t  tgt_id;
    node_id_t  src_id;
    txn_id_t   txn_id;
    rsp_op_e   opcode;
    dbid_t     dbid;
    cstate_e   resp;
    logic      pass_dirty;
    resp_err_e err;
  } rsp_flit_t;

  typedef struct packed {
    node_id_t          tgt_id;
    node_id_t          src_id;
    txn_id_t           txn_id;
    dat_op_e           opcode;
    dbid_t             dbid;
    cstate_e           resp;
    logic              pass_dirty;
    resp_err_e         err;
    logic              data_id;
    logic [BE_W-1:0]   be;
    logic [DATA_W-1:0] data;
  } dat_flit_t;

  // ==========================================================================
  // AXI4 master
  // ==========================================================================

  localparam int AXI_ID_W = 6;
  localparam int AXI_ADDR_W = 48;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ==========================================================================
  // APB4 slave
  // ==========================================================================

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ==========================================================================
  // Directory entry
  // ==========================================================================

  typedef enum logic [2:0] {
    FMT_INV    = 3'h0,
    FMT_EX     = 3'h1,
    FMT_SH1    = 3'h2,
    FMT_SH2    = 3'h3,
    FMT_SH3    = 3'h4,
    FMT_COARSE = 3'h5
  } fmt_e;

  localparam int SHR_W = 18;
  localparam int GROUPS = 16;
  localparam int GROUP_SIZE = 4;

  typedef logic [SHR_W-1:0] sharers_t;

  typedef struct packed {
    fmt_e     fmt;
    sharers_t sharers;
  } state_t;

  typedef struct packed {
    tag_t     tag;
    fmt_e     fmt;
    sharers_t sharers;
  } entry_t;

  localparam int ENTRY_DATA_W = $bits(entry_t);
  localparam int ECC_W = 7;
  localparam int ENTRY_W = ENTRY_DATA_W + ECC_W;
  localparam int PLRU_W = NUM_WAYS - 1;
  localparam int ROW_W = NUM_WAYS * ENTRY_W + PLRU_W;

  typedef struct packed {
    logic [ECC_W-1:0] check;
    entry_t           entry;
  } coded_entry_t;

  typedef struct packed {
    logic [PLRU_W-1:0]           plru;
    coded_entry_t [NUM_WAYS-1:0] ways;
  } dir_row_t;

  // Victim entry
  typedef enum logic [1:0] {
    VIC_FREE     = 2'h0,
    VIC_VALID    = 2'h1,
    VIC_DRAINING = 2'h2
  } vic_state_e;

  typedef struct packed {
    vic_state_e vstate;
    line_t      line;
    fmt_e       fmt;
    sharers_t   sharers;
  } vic_entry_t;

  // Location of a line held by a tracker
  typedef struct packed {
    logic                                         valid;
    logic                                         in_vic;
    logic [((VIC_W > WAY_W) ? VIC_W : WAY_W)-1:0] index;
  } loc_t;

  // ==========================================================================
  // Entry helpers
  // ==========================================================================

  function automatic core_id_t shr_ptr(sharers_t sharers, int slot);
    return sharers[slot*CORE_W+:CORE_W];
  endfunction

  function automatic logic [GROUPS-1:0] shr_groups(state_t state);
    logic [GROUPS-1:0] groups;
    groups = '0;
    unique case (state.fmt)
      FMT_EX, FMT_SH1: groups[shr_ptr(state.sharers, 0) [CORE_W-1:2]] = 1'b1;
      FMT_SH2: begin
        groups[shr_ptr(state.sharers, 0) [CORE_W-1:2]] = 1'b1;
        groups[shr_ptr(state.sharers, 1) [CORE_W-1:2]] = 1'b1;
      end
      FMT_SH3: begin
        groups[shr_ptr(state.sharers, 0) [CORE_W-1:2]] = 1'b1;
        groups[shr_ptr(state.sharers, 1) [CORE_W-1:2]] = 1'b1;
        groups[shr_ptr(state.sharers, 2) [CORE_W-1:2]] = 1'b1;
      end
      FMT_COARSE: groups = state.sharers[GROUPS-1:0];
      default: groups = '0;
    endcase
    return groups;
  endfunction

  // Precise pointer match; COARSE never counts as listing a core
  function automatic logic shr_lists_ptr(state_t state, core_id_t core);
    logic hit;
    hit = 1'b0;
    unique case (state.fmt)
      FMT_EX, FMT_SH1: hit = (shr_ptr(state.sharers, 0) == core);
      FMT_SH2: hit = (shr_ptr(state.sharers, 0) == core) || (shr_ptr(state.sharers, 1) == core);
      FMT_SH3:
      hit = (shr_ptr(state.sharers, 0) == core) || (shr_ptr(state.sharers, 1) == core) ||
          (shr_ptr(state.sharers, 2) == core);
      default: hit = 1'b0;
    endcase
    return hit;
  endfunction

  // May the entry cover this core (pointer match or marked coarse group)
  function automatic logic shr_covers(state_t state, core_id_t core);
    logic [GROUPS-1:0] groups;
    groups = state.sharers[GROUPS-1:0];
    if (state.fmt == FMT_COARSE) begin
      return groups[core[CORE_W-1:2]];
    end
    return shr_lists_ptr(state, core);
  endfunction

  function automatic state_t st_ex(core_id_t owner);
    state_t state;
    state.fmt     = FMT_EX;
    state.sharers = {{(SHR_W - CORE_W) {1'b0}}, owner};
    return state;
  endfunction

  // Add a sharer to a shared or coarse entry
  function automatic state_t shr_add(state_t state, core_id_t core);
    state_t              next;
    logic   [GROUPS-1:0] groups;
    next = state;
    if (shr_covers(state, core)) begin
      return next;
    end
    unique case (state.fmt)
      FMT_SH1: begin
        next.fmt           = FMT_SH2;
        next.sharers[11:6] = core;
      end
      FMT_SH2: begin
        next.fmt            = FMT_SH3;
        next.sharers[17:12] = core;
      end
      FMT_SH3: begin
        next.fmt                 = FMT_COARSE;
        groups                   = shr_groups(state);
        groups[core[CORE_W-1:2]] = 1'b1;
        next.sharers             = {{(SHR_W - GROUPS) {1'b0}}, groups};
      end
      FMT_COARSE: begin
        groups                   = state.sharers[GROUPS-1:0];
        groups[core[CORE_W-1:2]] = 1'b1;
        next.sharers             = {{(SHR_W - GROUPS) {1'b0}}, groups};
      end
      default: begin
        next.fmt     = FMT_SH1;
        next.sharers = {{(SHR_W - CORE_W) {1'b0}}, core};
      end
    endcase
    return next;
  endfunction

  // Remove a core from pointer formats; COARSE is left unchanged
  function automatic state_t shr_remove(state_t state, core_id_t core);
    state_t   next;
    core_id_t ptr0;
    core_id_t ptr1;
    core_id_t ptr2;
    next = state;
    ptr0 = shr_ptr(state.sharers, 0);
    ptr1 = shr_ptr(state.sharers, 1);
    ptr2 = shr_ptr(state.sharers, 2);
    unique case (state.fmt)
      FMT_EX, FMT_SH1: begin
        if (ptr0 == core) begin
          next.fmt     = FMT_INV;
          next.sharers = '0;
        end
      end
      FMT_SH2: begin
        if (ptr0 == core) begin
          next.fmt     = FMT_SH1;
          next.sharers = {{(SHR_W - CORE_W) {1'b0}}, ptr1};
        end else if (ptr1 == core) begin
          next.fmt     = FMT_SH1;
          next.sharers = {{(SHR_W - CORE_W) {1'b0}}, ptr0};
        end
      end
      FMT_SH3: begin
        if (ptr0 == core) begin
          next.fmt     = FMT_SH2;
          next.sharers = {{(SHR_W - 2 * CORE_W) {1'b0}}, ptr2, ptr1};
        end else if (ptr1 == core) begin
          next.fmt     = FMT_SH2;
          next.sharers = {{(SHR_W - 2 * CORE_W) {1'b0}}, ptr2, ptr0};
        end else if (ptr2 == core) begin
          next.fmt     = FMT_SH2;
          next.sharers = {{(SHR_W - 2 * CORE_W) {1'b0}}, ptr1, ptr0};
        end
      end
      default: next = state;
    endcase
    return next;
  endfunction

  // ==========================================================================
  // Atomic ALU
  // ==========================================================================

  // Operand size as log2 of bytes (REQ size field), and byte offset in a beat
  localparam int AMO_SIZE_W = 3;
  localparam int BEAT_OFS_W = $clog2(BE_W);

  typedef logic [AMO_SIZE_W-1:0] amo_size_t;
  typedef logic [BEAT_OFS_W-1:0] beat_ofs_t;

  // The ALU sees the aligned 16 bytes of the old line that hold the addressed bytes
  localparam int AMO_WINDOW_BYTES = 16;
  localparam int AMO_WINDOW_W = AMO_WINDOW_BYTES * 8;

  // Atomic run in the data buffer: the old line takes the new value and the
  // operand line the old value of the addressed bytes
  typedef struct packed {
    trk_idx_t            trk;
    logic [DATBUF_W-1:0] old_line;
    logic [DATBUF_W-1:0] operand_line;
    req_op_e             opcode;
    amo_size_t           size;
    amo_op_e             amo_op;
    logic                data_id;
    beat_ofs_t           offset;
  } trk_dat_amo_t;

endpackage
