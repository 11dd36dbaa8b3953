# ============================================================================
# mhn_top.sdc : Timing constraints of the home-node slice
# ============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clock_period           2604.0
set clock_setup_margin     30.0
set clock_hold_margin      10.0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $clock_setup_margin [get_clocks clk]
set_clock_uncertainty -hold  $clock_hold_margin  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Shares of the period spent outside the slice. A maximum input delay is the
# sender's clock-to-output and wire, so the slice gets the rest of the period.
# The mesh and memory sides get 40 % each way, which leaves 20 % for a path
# that crosses the slice from an input to an output without a register.
# m_axi_rready leaves a flop of the R skid buffer, so dat_out_ready has no
# path to it. The register port is a short local bus and gets 30 % each way.
set mesh_input_max_share   0.40
set mesh_output_max_share  0.40
set apb_input_max_share    0.30
set apb_output_max_share   0.30
set output_min_share       0.00

# A minimum input delay is the fastest the sender can change at the port. It is
# taken as a flop whose clock has no insertion delay and no wire to the port.
# DFFHQNx1 CLK to QN falls in 32.2 ps at the fast corner (5 ps slew, 0.72 fF)
set sender_clock_to_output_min 32.0

set mesh_inputs [get_ports {
  req_in_valid req_in_flit*
  snp_out_ready
  rsp_in_valid rsp_in_flit* rsp_out_ready
  dat_in_valid dat_in_flit* dat_out_ready
  m_axi_awready m_axi_wready
  m_axi_bvalid m_axi_bid* m_axi_bresp*
  m_axi_arready
  m_axi_rvalid m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast
  strap_slice_idx* strap_node_id*
}]

set mesh_outputs [get_ports {
  req_in_ready
  snp_out_valid snp_out_flit*
  rsp_in_ready rsp_out_valid rsp_out_flit*
  dat_in_ready dat_out_valid dat_out_flit*
  m_axi_awvalid m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize*
  m_axi_awburst* m_axi_awlock m_axi_awcache* m_axi_awprot* m_axi_awqos*
  m_axi_wvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast
  m_axi_bready
  m_axi_arvalid m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize*
  m_axi_arburst* m_axi_arlock m_axi_arcache* m_axi_arprot* m_axi_arqos*
  m_axi_rready
  irq_err
}]

set apb_inputs  [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set apb_outputs [get_ports {apb_pready apb_prdata* apb_pslverr}]
set reset_input [get_ports rst_n]

# ----------------------------------------------------------------------------
# Input and output delays
# ----------------------------------------------------------------------------

set input_min  $sender_clock_to_output_min
set output_min [expr {$output_min_share * $clock_period}]

set_input_delay  -clock clk -max [expr {$mesh_input_max_share * $clock_period}] $mesh_inputs
set_input_delay  -clock clk -min $input_min                                     $mesh_inputs
set_input_delay  -clock clk -max [expr {$apb_input_max_share * $clock_period}]  $apb_inputs
set_input_delay  -clock clk -min $input_min                                     $apb_inputs

# rst_n is a false path below, so these delays time nothing. Its release is
# taken by the reset synchronizer, and the clears behind it are timed for
# recovery and removal in layout. The flop figure keeps both delays defined.
set_input_delay  -clock clk -max [expr {$mesh_input_max_share * $clock_period}] $reset_input
set_input_delay  -clock clk -min $input_min                                     $reset_input

set_output_delay -clock clk -max [expr {$mesh_output_max_share * $clock_period}] $mesh_outputs
set_output_delay -clock clk -min $output_min                                     $mesh_outputs
set_output_delay -clock clk -max [expr {$apb_output_max_share * $clock_period}]  $apb_outputs
set_output_delay -clock clk -min $output_min                                     $apb_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# The reset port is asynchronous. It only reaches the synchronizer, whose
# first stage takes the crossing.
set_false_path -from $reset_input

# Recovery and removal checks on the asynchronous clear pins are left out
# until the reset net is buffered in placement, because an unbuffered net of
# some 30,000 loads would make synthesis treat the whole clock as missed. The
# layout flow takes this exception back before clock tree synthesis.
set_false_path -to [all_registers -async_pins]
