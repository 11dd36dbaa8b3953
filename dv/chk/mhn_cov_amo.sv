// ============================================================================
// mhn_cov_amo.sv : Atomic ALU cover points
// ============================================================================

module mhn_cov_amo
  import mhn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input req_op_e   in_opcode,
    input amo_size_t in_size,
    input amo_op_e   in_amo_op
);

  // ==========================================================================
  // Operation and operand size
  // ==========================================================================

  // Sizes are log2 of the operand bytes, as in the REQ size field
`define MHN_COV_ALU(label, opcode, operation, size) \
  label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) \
      in_valid && (in_opcode == opcode) && (in_amo_op == operation) && (in_size == size));

  // AtomicStore
  `MHN_COV_ALU(c_store_add_1, REQ_ATOMIC_STORE, AMO_ADD, 3'd0)
  `MHN_COV_ALU(c_store_add_2, REQ_ATOMIC_STORE, AMO_ADD, 3'd1)
  `MHN_COV_ALU(c_store_add_4, REQ_ATOMIC_STORE, AMO_ADD, 3'd2)
  `MHN_COV_ALU(c_store_add_8, REQ_ATOMIC_STORE, AMO_ADD, 3'd3)
  `MHN_COV_ALU(c_store_clr_1, REQ_ATOMIC_STORE, AMO_CLR, 3'd0)
  `MHN_COV_ALU(c_store_clr_2, REQ_ATOMIC_STORE, AMO_CLR, 3'd1)
  `MHN_COV_ALU(c_store_clr_4, REQ_ATOMIC_STORE, AMO_CLR, 3'd2)
  `MHN_COV_ALU(c_store_clr_8, REQ_ATOMIC_STORE, AMO_CLR, 3'd3)
  `MHN_COV_ALU(c_store_set_1, REQ_ATOMIC_STORE, AMO_SET, 3'd0)
  `MHN_COV_ALU(c_store_set_2, REQ_ATOMIC_STORE, AMO_SET, 3'd1)
  `MHN_COV_ALU(c_store_set_4, REQ_ATOMIC_STORE, AMO_SET, 3'd2)
  `MHN_COV_ALU(c_store_set_8, REQ_ATOMIC_STORE, AMO_SET, 3'd3)
  `MHN_COV_ALU(c_store_eor_1, REQ_ATOMIC_STORE, AMO_EOR, 3'd0)
  `MHN_COV_ALU(c_store_eor_2, REQ_ATOMIC_STORE, AMO_EOR, 3'd1)
  `MHN_COV_ALU(c_store_eor_4, REQ_ATOMIC_STORE, AMO_EOR, 3'd2)
  `MHN_COV_ALU(c_store_eor_8, REQ_ATOMIC_STORE, AMO_EOR, 3'd3)
  `MHN_COV_ALU(c_store_smax_1, REQ_ATOMIC_STORE, AMO_SMAX, 3'd0)
  `MHN_COV_ALU(c_store_smax_2, REQ_ATOMIC_STORE, AMO_SMAX, 3'd1)
  `MHN_COV_ALU(c_store_smax_4, REQ_ATOMIC_STORE, AMO_SMAX, 3'd2)
  `MHN_COV_ALU(c_store_smax_8, REQ_ATOMIC_STORE, AMO_SMAX, 3'd3)
  `MHN_COV_ALU(c_store_smin_1, REQ_ATOMIC_STORE, AMO_SMIN, 3'd0)
  `MHN_COV_ALU(c_store_smin_2, REQ_ATOMIC_STORE, AMO_SMIN, 3'd1)
  `MHN_COV_ALU(c_store_smin_4, REQ_ATOMIC_STORE, AMO_SMIN, 3'd2)
  `MHN_COV_ALU(c_store_smin_8, REQ_ATOMIC_STORE, AMO_SMIN, 3'd3)
  `MHN_COV_ALU(c_store_umax_1, REQ_ATOMIC_STORE, AMO_UMAX, 3'd0)
  `MHN_COV_ALU(c_store_umax_2, REQ_ATOMIC_STORE, AMO_UMAX, 3'd1)
  `MHN_COV_ALU(c_store_umax_4, REQ_ATOMIC_STORE, AMO_UMAX, 3'd2)
  `MHN_COV_ALU(c_store_umax_8, REQ_ATOMIC_STORE, AMO_UMAX, 3'd3)
  `MHN_COV_ALU(c_store_umin_1, REQ_ATOMIC_STORE, AMO_UMIN, 3'd0)
  `MHN_COV_ALU(c_store_umin_2, REQ_ATOMIC_STORE, AMO_UMIN, 3'd1)
  `MHN_COV_ALU(c_store_umin_4, REQ_ATOMIC_STORE, AMO_UMIN, 3'd2)
  `MHN_COV_ALU(c_store_umin_8, REQ_ATOMIC_STORE, AMO_UMIN, 3'd3)

  // AtomicLoad
  `MHN_COV_ALU(c_load_add_1, REQ_ATOMIC_LOAD, AMO_ADD, 3'd0)
  `MHN_COV_ALU(c_load_add_2, REQ_ATOMIC_LOAD, AMO_ADD, 3'd1)
  `MHN_COV_ALU(c_load_add_4, REQ_ATOMIC_LOAD, AMO_ADD, 3'd2)
  `MHN_COV_ALU(c_load_add_8, REQ_ATOMIC_LOAD, AMO_ADD, 3'd3)
  `MHN_COV_ALU(c_load_clr_1, REQ_ATOMIC_LOAD, AMO_CLR, 3'd0)
  `MHN_COV_ALU(c_load_clr_2, REQ_ATOMIC_LOAD, AMO_CLR, 3'd1)
  `MHN_COV_ALU(c_load_clr_4, REQ_ATOMIC_LOAD, AMO_CLR, 3'd2)
  `MHN_COV_ALU(c_load_clr_8, REQ_ATOMIC_LOAD, AMO_CLR, 3'd3)
  `MHN_COV_ALU(c_load_set_1, REQ_ATOMIC_LOAD, AMO_SET, 3'd0)
  `MHN_COV_ALU(c_load_set_2, REQ_ATOMIC_LOAD, AMO_SET, 3'd1)
  `MHN_COV_ALU(c_load_set_4, REQ_ATOMIC_LOAD, AMO_SET, 3'd2)
  `MHN_COV_ALU(c_load_set_8, REQ_ATOMIC_LOAD, AMO_SET, 3'd3)
  `MHN_COV_ALU(c_load_eor_1, REQ_ATOMIC_LOAD, AMO_EOR, 3'd0)
  `MHN_COV_ALU(c_load_eor_2, REQ_ATOMIC_LOAD, AMO_EOR, 3'd1)
  `MHN_COV_ALU(c_load_eor_4, REQ_ATOMIC_LOAD, AMO_EOR, 3'd2)
  `MHN_COV_ALU(c_load_eor_8, REQ_ATOMIC_LOAD, AMO_EOR, 3'd3)
  `MHN_COV_ALU(c_load_smax_1, REQ_ATOMIC_LOAD, AMO_SMAX, 3'd0)
  `MHN_COV_ALU(c_load_smax_2, REQ_ATOMIC_LOAD, AMO_SMAX, 3'd1)
  `MHN_COV_ALU(c_load_smax_4, REQ_ATOMIC_LOAD, AMO_SMAX, 3'd2)
  `MHN_COV_ALU(c_load_smax_8, REQ_ATOMIC_LOAD, AMO_SMAX, 3'd3)
  `MHN_COV_ALU(c_load_smin_1, REQ_ATOMIC_LOAD, AMO_SMIN, 3'd0)
  `MHN_COV_ALU(c_load_smin_2, REQ_ATOMIC_LOAD, AMO_SMIN, 3'd1)
  `MHN_COV_ALU(c_load_smin_4, REQ_ATOMIC_LOAD, AMO_SMIN, 3'd2)
  `MHN_COV_ALU(c_load_smin_8, REQ_ATOMIC_LOAD, AMO_SMIN, 3'd3)
  `MHN_COV_ALU(c_load_umax_1, REQ_ATOMIC_LOAD, AMO_UMAX, 3'd0)
  `MHN_COV_ALU(c_load_umax_2, REQ_ATOMIC_LOAD, AMO_UMAX, 3'd1)
  `MHN_COV_ALU(c_load_umax_4, REQ_ATOMIC_LOAD, AMO_UMAX, 3'd2)
  `MHN_COV_ALU(c_load_umax_8, REQ_ATOMIC_LOAD, AMO_UMAX, 3'd3)
  `MHN_COV_ALU(c_load_umin_1, REQ_ATOMIC_LOAD, AMO_UMIN, 3'd0)
  `MHN_COV_ALU(c_load_umin_2, REQ_ATOMIC_LOAD, AMO_UMIN, 3'd1)
  `MHN_COV_ALU(c_load_umin_4, REQ_ATOMIC_LOAD, AMO_UMIN, 3'd2)
  `MHN_COV_ALU(c_load_umin_8, REQ_ATOMIC_LOAD, AMO_UMIN, 3'd3)

  // AtomicSwap and AtomicCompare, whose operation field is unused
  `MHN_COV_ALU(c_swap_1, REQ_ATOMIC_SWAP, in_amo_op, 3'd0)
  `MHN_COV_ALU(c_swap_2, REQ_ATOMIC_SWAP, in_amo_op, 3'd1)
  `MHN_COV_ALU(c_swap_4, REQ_ATOMIC_SWAP, in_amo_op, 3'd2)
  `MHN_COV_ALU(c_swap_8, REQ_ATOMIC_SWAP, in_amo_op, 3'd3)
  `MHN_COV_ALU(c_compare_2, REQ_ATOMIC_COMPARE, in_amo_op, 3'd1)
  `MHN_COV_ALU(c_compare_4, REQ_ATOMIC_COMPARE, in_amo_op, 3'd2)
  `MHN_COV_ALU(c_compare_8, REQ_ATOMIC_COMPARE, in_amo_op, 3'd3)
  `MHN_COV_ALU(c_compare_16, REQ_ATOMIC_COMPARE, in_amo_op, 3'd4)

`undef MHN_COV_ALU

endmodule

bind mhn_amo mhn_cov_amo u_mhn_cov_amo (.*);
