// ============================================================================
// mhn_amo_ref.svh  Reference results of atomic requests
// ============================================================================

typedef bit [127:0] amo_value_t;

// One atomic as the requester describes it
typedef struct {
  req_op_e    opcode;
  amo_op_e    amo_op;
  int         size;
  int         offset;
  amo_value_t operand;
  amo_value_t swap;
} amo_desc_t;

class mhn_amo_ref;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  static function bit is_atomic(req_op_e opcode);
    return opcode inside {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
  endfunction

  static function int bytes_of(int size);
    return 1 << size;
  endfunction

  static function bit legal(req_op_e opcode, int size, int offset);
    if (opcode == REQ_ATOMIC_COMPARE) begin
      if (size < 1 || size > 4) return 1'b0;
    end else if (size < 0 || size > 3) begin
      return 1'b0;
    end
    return offset % bytes_of(size) == 0;
  endfunction

  static function amo_value_t mask_of(int bytes);
    amo_value_t mask;
    mask = '0;
    for (int index = 0; index < bytes * 8; index++) mask[index] = 1'b1;
    return mask;
  endfunction

  // Bytes [offset, offset + bytes) of a line, little-endian
  static function amo_value_t extract(line_data_t line, int offset, int bytes);
    amo_value_t value;
    value = '0;
    for (int index = 0; index < bytes; index++) value[index*8+:8] = line[(offset+index)*8+:8];
    return value;
  endfunction

  static function line_data_t insert(line_data_t line, int offset, int bytes, amo_value_t value);
    for (int index = 0; index < bytes; index++) line[(offset+index)*8+:8] = value[index*8+:8];
    return line;
  endfunction

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------

  // Signed order of two values of the given width
  static function bit signed_less(amo_value_t left, amo_value_t right, int bytes);
    bit left_sign;
    bit right_sign;
    left_sign  = left[bytes*8-1];
    right_sign = right[bytes*8-1];
    if (left_sign != right_sign) return left_sign;
    return left < right;
  endfunction

  // New value of the addressed bytes
  static function amo_value_t new_value(amo_desc_t amo, amo_value_t old);
    amo_value_t mask;
    amo_value_t operand;
    amo_value_t result;
    int         bytes;
    bytes   = bytes_of(amo.size);
    mask    = mask_of(bytes);
    old     = old & mask;
    operand = amo.operand & mask;
    case (amo.opcode)
      REQ_ATOMIC_SWAP: result = operand;
      REQ_ATOMIC_COMPARE: result = (old == operand) ? (amo.swap & mask) : old;
      default: begin
        case (amo.amo_op)
          AMO_ADD:  result = old + operand;
          AMO_CLR:  result = old & ~operand;
          AMO_SET:  result = old | operand;
          AMO_EOR:  result = old ^ operand;
          AMO_SMAX: result = signed_less(old, operand, bytes) ? operand : old;
          AMO_SMIN: result = signed_less(operand, old, bytes) ? operand : old;
          AMO_UMAX: result = (old < operand) ? operand : old;
          AMO_UMIN: result = (operand < old) ? operand : old;
          default:  result = old;
        endcase
      end
    endcase
    return result & mask;
  endfunction

  // The line written to memory: the new value in the addressed bytes, the old line elsewhere
  static function line_data_t new_line(amo_desc_t amo, line_data_t old_line);
    amo_value_t old;
    old = extract(old_line, amo.offset, bytes_of(amo.size));
    return insert(old_line, amo.offset, bytes_of(amo.size), new_value(amo, old));
  endfunction

  // --------------------------------------------------------------------------
  // Flits
  // --------------------------------------------------------------------------

  // Byte enables of the operand over the line; AtomicCompare adds the swap
  // value at the offset XOR its size, in the same beat
  static function bit [63:0] operand_be(amo_desc_t amo);
    bit [63:0] be;
    int        bytes;
    bytes = bytes_of(amo.size);
    be    = '0;
    for (int index = 0; index < bytes; index++) begin
      be[amo.offset+index] = 1'b1;
      if (amo.opcode == REQ_ATOMIC_COMPARE) be[(amo.offset^bytes)+index] = 1'b1;
    end
    return be;
  endfunction

  static function line_data_t operand_line(amo_desc_t amo);
    line_data_t line;
    int         bytes;
    bytes = bytes_of(amo.size);
    line  = '0;
    line  = insert(line, amo.offset, bytes, amo.operand);
    if (amo.opcode == REQ_ATOMIC_COMPARE) line = insert(line, amo.offset ^ bytes, bytes, amo.swap);
    return line;
  endfunction

  // Byte enables of the old value in CompData
  static function bit [63:0] result_be(amo_desc_t amo);
    bit [63:0] be;
    be = '0;
    for (int index = 0; index < bytes_of(amo.size); index++) be[amo.offset+index] = 1'b1;
    return be;
  endfunction

  // Random atomic of a random kind, size and aligned offset
  static function amo_desc_t random_desc();
    amo_desc_t amo;
    int        pick;
    pick = $urandom_range(3, 0);
    amo.opcode = pick == 0 ? REQ_ATOMIC_STORE : pick == 1 ? REQ_ATOMIC_LOAD :
        pick == 2 ? REQ_ATOMIC_SWAP : REQ_ATOMIC_COMPARE;
    amo.amo_op = amo_op_e'(3'($urandom_range(7, 0)));
    amo.size = amo.opcode == REQ_ATOMIC_COMPARE ? $urandom_range(4, 1) : $urandom_range(3, 0);
    amo.offset = $urandom_range(63, 0) & ~(mhn_amo_ref::bytes_of(amo.size) - 1);
    amo.operand = {$urandom(), $urandom(), $urandom(), $urandom()};
    amo.swap = {$urandom(), $urandom(), $urandom(), $urandom()};
    return amo;
  endfunction

  static function string str(amo_desc_t amo);
    string name;
    name = amo.opcode == REQ_ATOMIC_STORE || amo.opcode == REQ_ATOMIC_LOAD ?
        $sformatf("%s.%s", amo.opcode.name(), amo.amo_op.name()) : amo.opcode.name();
    return $sformatf("%s size %0d offset %0d", name, amo.size, amo.offset);
  endfunction

endclass
